// oxbow_ijtag_xrst_binds: oxbow_edge_change_chk (tests/common) on the words
// that the rst_ni-only flops of clk_i sample from the crossings' clk_i ends
// (specification sections 4 and 12): the X1 ofs word and the X3 delay-enable
// word as they enter the arbiter, and X5's valid and command word as the bus
// master reads them, each with its reader's reset. A trst that clears a
// crossing end between clk_i edges shows here as a change outside an edge.

bind oxbow_ijtag_arbiter oxbow_edge_change_chk #(
    .WIDTH($bits(oxbow_ijtag_pkg::ofs_upd_t))
) u_net_ofs_edge_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sig_i (net_ofs_i)
);

bind oxbow_ijtag_arbiter oxbow_edge_change_chk #(
    .WIDTH(NUM_CH)
) u_net_dm_en_edge_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sig_i (net_dm_en_i)
);

bind oxbow_ijtag_avmm_bridge oxbow_edge_change_chk #(
    .WIDTH(1 + $bits(oxbow_ijtag_pkg::br_upd_t))
) u_cmd_edge_chk (
    .clk_i (clk_i),
    .rst_ni(bus_rst_ni),
    .sig_i ({cmd_valid, cmd_clk})
);

// Every crossing's load against its source's held word (section 9.4)
bind oxbow_xfer oxbow_ijtag_xfer_hold_chk #(
    .WIDTH(WIDTH)
) u_hold_chk (
    .dst_clk_i (dst_clk_i),
    .dst_rst_ni(dst_rst_ni),
    .load_i    (load),
    .hold_i    (hold_q)
);

// Lock mode AUTH: oxbow_auth's guard (por_ni alone) samples the protocol's
// verdict pulses, whose flops trst_ni and rst_ni clear (oxbow_auth specification,
// section 4: before or after the clear, never half cleared)
bind oxbow_auth_guard oxbow_edge_change_chk #(
    .WIDTH(2)
) u_verdict_edge_chk (
    .clk_i (clk_i),
    .rst_ni(por_ni),
    .sig_i ({fail_i, match_i})
);
