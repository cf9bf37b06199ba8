rtl/oxbow_auth/oxbow_auth_pkg.sv
rtl/common/oxbow_sync_cell.sv
rtl/common/oxbow_rst_sync.sv
rtl/common/oxbow_rst_join.sv
rtl/common/oxbow_xfer.sv
rtl/oxbow_auth/oxbow_auth_present.sv
rtl/oxbow_auth/oxbow_auth_guard.sv
rtl/oxbow_auth/oxbow_auth_protocol.sv
rtl/oxbow_auth/oxbow_auth_xfer.sv
rtl/oxbow_auth/oxbow_auth_tdr.sv
rtl/oxbow_auth/oxbow_auth_unlock.sv
rtl/oxbow_auth/oxbow_auth.sv
