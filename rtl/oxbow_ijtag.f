rtl/oxbow_ijtag/oxbow_ijtag_pkg.sv
rtl/oxbow_auth/oxbow_auth_pkg.sv
rtl/common/oxbow_sync_cell.sv
rtl/common/oxbow_rst_sync.sv
rtl/common/oxbow_rst_join.sv
rtl/common/oxbow_xfer.sv
rtl/oxbow_ijtag/oxbow_ijtag_tap.sv
rtl/oxbow_ijtag/oxbow_ijtag_sib.sv
rtl/oxbow_ijtag/oxbow_ijtag_sib_lock.sv
rtl/oxbow_ijtag/oxbow_ijtag_tdr.sv
rtl/oxbow_ijtag/oxbow_ijtag_key_lock.sv
rtl/oxbow_ijtag/oxbow_ijtag_ofs_tdr.sv
rtl/oxbow_ijtag/oxbow_ijtag_dly_tdr.sv
rtl/oxbow_ijtag/oxbow_ijtag_mon_tdr.sv
rtl/oxbow_ijtag/oxbow_ijtag_avmm_bridge.sv
rtl/oxbow_ijtag/oxbow_ijtag_arbiter.sv
rtl/oxbow_auth/oxbow_auth_present.sv
rtl/oxbow_auth/oxbow_auth_guard.sv
rtl/oxbow_auth/oxbow_auth_protocol.sv
rtl/oxbow_auth/oxbow_auth_xfer.sv
rtl/oxbow_auth/oxbow_auth_tdr.sv
rtl/oxbow_auth/oxbow_auth_unlock.sv
rtl/oxbow_auth/oxbow_auth.sv
rtl/oxbow_ijtag/oxbow_ijtag_net.sv
rtl/oxbow_ijtag/oxbow_ijtag.sv
