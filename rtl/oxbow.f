rtl/oxbow_pkg.sv
rtl/oxbow_sync_cell.sv
rtl/oxbow_rst_sync.sv
rtl/oxbow_ram_1r1w.sv
rtl/oxbow_frame_sched.sv
rtl/oxbow_afe_switch.sv
rtl/oxbow_offset_search.sv
rtl/oxbow_delay_readout.sv
rtl/oxbow_trim_bank.sv
rtl/oxbow_result_path.sv
rtl/oxbow_csr.sv
rtl/oxbow_monitor.sv
