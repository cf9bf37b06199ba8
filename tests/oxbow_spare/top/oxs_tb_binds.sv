// oxs_tb_binds: binds of the top bench only (not of the formal harness). The
// request queue's spare_req_i, sampled by flops on the block's reset, may
// change only at clk_i edges or in that reset (specification section 4).
bind oxbow_spare_request_queue oxbow_edge_change_chk #(
    .WIDTH(NUM_CH)
) u_req_edge_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sig_i (spare_req_i)
);
