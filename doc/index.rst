.. ============================================================================
.. index.rst : Holbrook-XENG datasheet contents
.. ============================================================================

=======================
Holbrook-XENG Datasheet
=======================

Holbrook-XENG is the X-engine of an FX correlator for an array receiver ASIC.
It forms every full-polarization visibility product of up to 64
dual-polarization antennas for up to 1,024 channels from 4-bit or 8-bit
complex samples, integrates them in external memory, and streams each finished
integration with per-baseline, per-group weights. The array can be split
into up to four subarrays of 8-antenna blocks, each with its own interval and
dump boundaries. It is written in Verilog-2005 for ASAP7 at one 480 MHz
clock, in a large build (64 antennas, four tile engines) and a small build
(32 antennas, one engine). This datasheet describes release 1.4, which adds
the tied-array beamformer (up to four beams from the frame buffer on a second
output stream) to release 1.3. Release 1.3 added Walsh phase-switch
demodulation and timed commits and writes output format version 3, release
1.2 added spectral-kurtosis flagging at ingest, and release 1.1 the subarrays
and output format version 2. The ``ID`` register gives 0x4858_0104.

The datasheet is made of the files below. The interface specification is
normative for everything seen at the ports and registers. The unit sections
describe how each unit meets it.

=====================  ==============================================
File                   Section
=====================  ==============================================
``interface.rst``      Interface specification (ports, formats,
                       registers, behaviour, unit interfaces)
``hx_ingest.rst``      Input path: hx_ingest and hx_ftbuf
``hx_compute.rst``     Compute front end: hx_tsched and hx_opnet
``hx_tile.rst``        Tile engine: hx_tile
``hx_lta.rst``         Long-term accumulator: hx_lta and its models
``hx_output.rst``      Integration and readout: hx_dump, hx_wgt and
                       hx_readout
``hx_beam.rst``        Tied-array beamformer: hx_beam
``hx_regs.rst``        Registers and test patterns: hx_csr and hx_tpg
``verification.rst``   Top-level test plan
``design_review.rst``  Findings of the plan reviews and their coverage
``known_issues.rst``   Failing tests, missed targets, features not built
``build.rst``          Make targets, lint, tests, mutants, flow
=====================  ==============================================
