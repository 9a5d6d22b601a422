+incdir+rtl
+define+HX_BUILD_SMALL
rtl/hx_reset_sync.v
rtl/hx_clock_gate.v
rtl/hx_ram_macro.v
rtl/hx_ram_sp.v
rtl/hx_fifo.v
rtl/hx_reg_slice.v
