# Holbrook-XENG

Holbrook-XENG (`hx_xeng`) is an FX-correlator X-engine for an array receiver
ASIC. It takes 4-bit complex samples of up to 64 dual-polarization antennas on
a 512-bit AXI4-Stream port, forms every visibility product of up to 1,024
channels with lockstep 16x16 tile engines, integrates them in external memory
over a 512-bit AXI4 master, and streams each finished integration with
per-baseline weights on a 512-bit AXI4-Stream port. The RTL is Verilog-2005
for ASAP7 at one 480 MHz clock. The datasheet is in `doc/`, starting with
`doc/interface.rst`.

## Block diagram

```
 s_axis ─► hx_ingest ─► hx_ftbuf (6 slots) ─► hx_opnet ─► hx_tile x E ─► hx_lta ◄─► m_axi
              │ token          ▲ acquire/release  ▲ rounds, enables      │ frame done   ▲ region reads
              ▼                │                  │                      ▼              │
           hx_dump ─ frame ─► hx_tsched ──────────┘                   hx_dump ─► hx_readout ─► m_axis
              │                                                                    ▲
              └─► hx_wgt (per group and pair) ─────────────────────── weights ────┘
 s_axil ─► hx_csr (configuration, counters, interrupt) ─► every unit
```

## Builds

| Build | File list | Antennas | Engines | Tiles (full polarization) |
|---|---|---|---|---|
| Large | `rtl/hx_xeng_large.f` | 64 | 4 | 36 |
| Small | `rtl/hx_xeng_small.f` | 32 | 1 | 10 |

## Features

Filled in with the state of this release below.

## Measured results

Filled in with the state of this release below.

## Running

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall`, slang and the Verible format check on both builds |
| `make test` | Every cocotb suite under `dv/tests` with Verilator |
| `make elab` | Yosys reads both builds and checks for latches, loops and driver faults |
| `make mutants` | The mutant rows of the units listed in `dv/mutants/enabled.txt` |
| `make model` | The Murphi protocol models in `dv/protocol` (outside CI) |
| `make formal` | The SymbiYosys proofs in `dv/formal` |

The test command, which `.ci/run` calls after installing its tools, is:

```
make ci
```
