rtl/ctrl/ipk_restart_table.v
rtl/ctrl/ipk_count_bank.v
rtl/ctrl/ipk_counters.v
rtl/ctrl/ipk_status_mirror.v
rtl/ctrl/ipk_status.v
rtl/ctrl/ipk_irq.v
rtl/ctrl/ipk_shadow_store.v
rtl/ctrl/ipk_apply_seq.v
rtl/ctrl/ipk_control.v
