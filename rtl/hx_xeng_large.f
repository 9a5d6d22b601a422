+incdir+rtl
+define+HX_BUILD_LARGE
rtl/hx_reset_sync.v
rtl/hx_reset_copy.v
rtl/hx_clock_gate.v
rtl/hx_ram_macro.v
rtl/hx_ram_sp.v
rtl/hx_fifo.v
rtl/hx_reg_slice.v
rtl/hx_csr_rules.v
rtl/hx_csr.v
rtl/hx_tpg.v
rtl/hx_ingest_config.v
rtl/hx_ingest_window.v
rtl/hx_ingest_sk.v
rtl/hx_ingest.v
rtl/hx_ftbuf.v
rtl/hx_dump.v
rtl/hx_wgt_bank.v
rtl/hx_wgt.v
rtl/hx_tsched_tiles.v
rtl/hx_tsched.v
rtl/hx_opnet_walsh.v
rtl/hx_opnet.v
rtl/hx_tile_cell.v
rtl/hx_tile_drain.v
rtl/hx_tile.v
rtl/hx_ram_1r1w.v
rtl/hx_lta_pack.v
rtl/hx_lta_issue.v
rtl/hx_lta_datapath.v
rtl/hx_lta_axi.v
rtl/hx_lta.v
rtl/hx_readout.v
rtl/hx_beam_phasor.v
rtl/hx_beam_weights.v
rtl/hx_beam_mac.v
rtl/hx_beam_reader.v
rtl/hx_beam_pack_requant.v
rtl/hx_beam_pack.v
rtl/hx_beam.v
rtl/hx_xeng.v
