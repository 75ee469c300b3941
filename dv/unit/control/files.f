+incdir+rtl
rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_ctx_pipe.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/ctrl/ipk_restart_table.v
rtl/ctrl/ipk_count_bank.v
rtl/ctrl/ipk_counters.v
rtl/ctrl/ipk_status_mirror.v
rtl/ctrl/ipk_status.v
rtl/ctrl/ipk_irq.v
rtl/ctrl/ipk_shadow_store.v
rtl/ctrl/ipk_apply_seq.v
rtl/ctrl/ipk_control.v
dv/sva/ipk_control_sva.sv
dv/sva/ipk_ctx_pipe_sva.sv
dv/sva/ipk_registers_sva.sv
