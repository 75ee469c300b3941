rtl/ctrl/ipk_restart_table.v
rtl/ctrl/ipk_control.v
