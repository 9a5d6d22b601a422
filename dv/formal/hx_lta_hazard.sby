# Hazard and frame order of the hx_lta issue queue and tracker at reduced
# size (2 CB slots per engine, 2 tracker entries, an RDB of 2 bursts, 2-bit
# burst addresses). Task one_engine is an unbounded proof by PDR at one engine.
# Task two_engines is a bounded check at two engines, depth 16. Paths are
# relative to the repository root.
[tasks]
one_engine
two_engines

[options]
one_engine: mode prove
two_engines: mode bmc
two_engines: depth 16

[engines]
one_engine: abc pdr
two_engines: abc bmc3

[script]
one_engine: read_slang -DFORMAL -I. -G NUM_ENG=1 hx_fifo.v hx_lta_issue.v hx_lta_issue_formal.sv --top hx_lta_issue_formal
two_engines: read_slang -DFORMAL -I. -G NUM_ENG=2 hx_fifo.v hx_lta_issue.v hx_lta_issue_formal.sv --top hx_lta_issue_formal
prep -top hx_lta_issue_formal

[files]
rtl/hx_defs.vh
rtl/hx_fifo.v
rtl/hx_lta_issue.v
dv/formal/hx_lta_issue_formal.sv
