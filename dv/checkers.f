dv/checkers/hx_handshake_checker.sv
dv/checkers/hx_fifo_checker.sv
dv/checkers/hx_reg_slice_checker.sv
dv/checkers/hx_ram_sp_checker.sv
dv/checkers/hx_reset_sync_checker.sv
dv/checkers/hx_port_reset_checker.sv
dv/checkers/hx_beam_top_checker.sv
dv/checkers/hx_beam_monitor.sv
dv/checkers/hx_clock_gate_checker.sv
dv/checkers/hx_common_binds.sv
dv/checkers/hx_top_binds.sv
dv/checkers/hx_tile_checker.sv
dv/checkers/hx_tile_power_monitor.sv
dv/checkers/hx_tile_binds.sv
dv/checkers/hx_output_checker.sv
dv/checkers/hx_output_binds.sv
dv/checkers/hx_ftbuf_checker.sv
dv/checkers/hx_ingest_checker.sv
dv/checkers/hx_input_binds.sv
dv/checkers/hx_ingest_sk_checker.sv
dv/checkers/hx_ingest_sk_binds.sv
dv/checkers/hx_compute_checker.sv
dv/checkers/hx_compute_binds.sv
dv/checkers/hx_lta_checker.sv
dv/checkers/hx_lta_internal_checker.sv
dv/checkers/hx_lta_binds.sv
dv/checkers/hx_tpg_checker.sv
dv/checkers/hx_tpg_binds.sv
dv/checkers/hx_xeng_cover_checker.sv
dv/checkers/hx_xeng_binds.sv
dv/checkers/hx_dump_checker.sv
dv/checkers/hx_dump_binds.sv
dv/checkers/hx_beam_checker.sv
dv/checkers/hx_beam_binds.sv
dv/checkers/hx_beam_pack_checker.sv
dv/checkers/hx_beam_pack_binds.sv
