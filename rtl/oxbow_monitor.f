rtl/oxbow_monitor/oxbow_monitor_pkg.sv
rtl/common/oxbow_sync_cell.sv
rtl/common/oxbow_rst_sync.sv
rtl/common/oxbow_ram_1r1w.sv
rtl/oxbow_monitor/oxbow_frame_sched.sv
rtl/oxbow_monitor/oxbow_afe_switch.sv
rtl/oxbow_monitor/oxbow_offset_search.sv
rtl/oxbow_monitor/oxbow_delay_readout.sv
rtl/oxbow_monitor/oxbow_trim_bank.sv
rtl/oxbow_monitor/oxbow_result_path.sv
rtl/oxbow_monitor/oxbow_csr.sv
rtl/oxbow_monitor/oxbow_monitor.sv
