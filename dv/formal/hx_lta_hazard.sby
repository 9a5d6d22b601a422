# Hazard and frame order of the hx_lta issue queue and tracker at reduced
# size (2 CB slots per engine, 2 tracker entries, an RDB of 2 bursts, 2-bit
# burst addresses). Both tasks are bounded checks: two engines to depth 17 and
# one engine to depth 18. Paths are relative to the repository root.
[tasks]
two_engines
one_engine

[options]
mode bmc
two_engines: depth 17
one_engine: depth 18

[engines]
abc bmc3

[script]
two_engines: read_slang -DFORMAL -I. -G NUM_ENG=2 hx_fifo.v hx_lta_issue.v hx_lta_issue_formal.sv --top hx_lta_issue_formal
one_engine: read_slang -DFORMAL -I. -G NUM_ENG=1 hx_fifo.v hx_lta_issue.v hx_lta_issue_formal.sv --top hx_lta_issue_formal
prep -top hx_lta_issue_formal

[files]
rtl/hx_defs.vh
rtl/hx_fifo.v
rtl/hx_lta_issue.v
dv/formal/hx_lta_issue_formal.sv
