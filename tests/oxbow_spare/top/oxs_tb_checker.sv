// oxs_tb_checker: at every rising edge compares every output of the block
// with the model's prediction (controls, irq, read data), runs the
// electrical-rule checker on the actual controls, then steps the model with
// the inputs held before the edge. Logs every control change for the tests.
module oxs_tb_checker #(
    parameter int NUM_CH = 16,
    parameter int NUM_SPARE = 2
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             sync_i,
    input logic [   NUM_CH-1:0]             spare_req_i,
    input logic [NUM_SPARE-1:0]             spare_fault_i,
    input logic [          5:0]             avs_address_i,
    input logic                             avs_read_i,
    input logic                             avs_write_i,
    input logic [         31:0]             avs_writedata_i,
    input logic [          3:0]             avs_byteenable_i,
    input logic [         31:0]             avs_readdata_o,
    input logic                             avs_readdatavalid_o,
    input logic                             avs_waitrequest_o,
    input logic                             irq_o,
    input logic [   NUM_CH-1:0]             pri_in_iso_o,
    input logic [   NUM_CH-1:0]             pri_out_iso_o,
    input logic [   NUM_CH-1:0]             pri_pwr_dn_o,
    input logic [NUM_SPARE-1:0]             sp_pwr_en_o,
    input logic [NUM_SPARE-1:0]             sp_in_en_o,
    input logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_o,
    input logic [NUM_SPARE-1:0]             sp_out_en_o,
    input logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel_o
);
  import oxbow_spare_model_pkg::*;
  import oxbow_spare_tb_pkg::*;

  typedef struct {
    longint e;  // edge at which the flop took the new value
    string sig;
    int idx;
    bit val;
  } change_t;

  change_t changes[$];
  bit armed = 0;  // the model and the block have both seen reset
  // +rules_only: the electrical rules alone, without the model comparison
  // (to show that they catch a fault on their own)
  bit rules_only = 0;
  initial rules_only = $test$plusargs("rules_only");
  int n_mismatch = 0;
  m_ctrl_t last_ctl;
  bit last_irq = 0;

  initial begin
    model = new(NUM_CH, NUM_SPARE);
    rules = new(NUM_CH, NUM_SPARE);
    last_ctl = m_ctrl_reset();
  end

  function automatic m_ctrl_t dut_ctl();
    m_ctrl_t ctl;
    ctl = m_ctrl_reset();
    for (int c = 0; c < NUM_CH; c++) begin
      ctl.pri_in_iso[c]  = pri_in_iso_o[c] === 1'b1;
      ctl.pri_out_iso[c] = pri_out_iso_o[c] === 1'b1;
      ctl.pri_pwr_dn[c]  = pri_pwr_dn_o[c] === 1'b1;
    end
    for (int s = 0; s < NUM_SPARE; s++) begin
      ctl.sp_pwr_en[s] = sp_pwr_en_o[s] === 1'b1;
      ctl.sp_in_en[s]  = sp_in_en_o[s] === 1'b1;
      ctl.sp_out_en[s] = sp_out_en_o[s] === 1'b1;
      for (int c = 0; c < NUM_CH; c++) begin
        ctl.sp_in_sel[s][c]  = sp_in_sel_o[s][c] === 1'b1;
        ctl.sp_out_sel[s][c] = sp_out_sel_o[s][c] === 1'b1;
      end
    end
    return ctl;
  endfunction

  function automatic void mismatch(string what, longint got, longint exp);
    n_mismatch++;
    tb_error($sformatf(
             "output of edge %0d: %s got 0x%0h expected 0x%0h (model state %0d kind %0d ch %0d)",
             edge_now - 1,
             what,
             got,
             exp,
             model.sq.seq.state,
             model.sq.seq.kind,
             model.sq.seq.ch
             ));
  endfunction

  function automatic void log_changes(m_ctrl_t ctl);
    for (int c = 0; c < NUM_CH; c++) begin
      if (ctl.pri_in_iso[c] != last_ctl.pri_in_iso[c])
        changes.push_back('{edge_now - 1, "pri_in_iso", c, ctl.pri_in_iso[c]});
      if (ctl.pri_out_iso[c] != last_ctl.pri_out_iso[c])
        changes.push_back('{edge_now - 1, "pri_out_iso", c, ctl.pri_out_iso[c]});
      if (ctl.pri_pwr_dn[c] != last_ctl.pri_pwr_dn[c])
        changes.push_back('{edge_now - 1, "pri_pwr_dn", c, ctl.pri_pwr_dn[c]});
    end
    for (int s = 0; s < NUM_SPARE; s++) begin
      if (ctl.sp_pwr_en[s] != last_ctl.sp_pwr_en[s])
        changes.push_back('{edge_now - 1, "sp_pwr_en", s, ctl.sp_pwr_en[s]});
      if (ctl.sp_in_en[s] != last_ctl.sp_in_en[s])
        changes.push_back('{edge_now - 1, "sp_in_en", s, ctl.sp_in_en[s]});
      if (ctl.sp_out_en[s] != last_ctl.sp_out_en[s])
        changes.push_back('{edge_now - 1, "sp_out_en", s, ctl.sp_out_en[s]});
    end
    if (irq_o !== last_irq) changes.push_back('{edge_now - 1, "irq", 0, irq_o === 1'b1});
    last_ctl = ctl;
    last_irq = irq_o === 1'b1;
  endfunction

  // First logged change of sig[idx] to val at or after edge from, -1 if none
  function automatic longint change_edge(string sig, int idx, bit val, longint from);
    foreach (changes[k])
    if (changes[k].e >= from && changes[k].sig == sig && changes[k].idx == idx && changes[k].val == val)
      return changes[k].e;
    return -1;
  endfunction

  function automatic void compare(m_ctrl_t ctl);
    m_ctrl_t exp;
    exp = model.drv.ctl;
    if (ctl.pri_in_iso != exp.pri_in_iso) mismatch("pri_in_iso", ctl.pri_in_iso, exp.pri_in_iso);
    if (ctl.pri_out_iso != exp.pri_out_iso)
      mismatch("pri_out_iso", ctl.pri_out_iso, exp.pri_out_iso);
    if (ctl.pri_pwr_dn != exp.pri_pwr_dn) mismatch("pri_pwr_dn", ctl.pri_pwr_dn, exp.pri_pwr_dn);
    if (ctl.sp_pwr_en != exp.sp_pwr_en) mismatch("sp_pwr_en", ctl.sp_pwr_en, exp.sp_pwr_en);
    if (ctl.sp_in_en != exp.sp_in_en) mismatch("sp_in_en", ctl.sp_in_en, exp.sp_in_en);
    if (ctl.sp_out_en != exp.sp_out_en) mismatch("sp_out_en", ctl.sp_out_en, exp.sp_out_en);
    for (int s = 0; s < NUM_SPARE; s++) begin
      if (ctl.sp_in_sel[s] != exp.sp_in_sel[s])
        mismatch($sformatf("sp_in_sel[%0d]", s), ctl.sp_in_sel[s], exp.sp_in_sel[s]);
      if (ctl.sp_out_sel[s] != exp.sp_out_sel[s])
        mismatch($sformatf("sp_out_sel[%0d]", s), ctl.sp_out_sel[s], exp.sp_out_sel[s]);
    end
    if ((irq_o === 1'b1) != model.csr.irq) mismatch("irq_o", irq_o, model.csr.irq);
    if ((avs_readdatavalid_o === 1'b1) != model.csr.rdv)
      mismatch("avs_readdatavalid_o", avs_readdatavalid_o, model.csr.rdv);
    if ((avs_readdata_o & model.csr.rmask) !== (model.csr.rdata & model.csr.rmask))
      mismatch($sformatf("avs_readdata_o (read of 0x%02h)", avs_address_i), avs_readdata_o,
               model.csr.rdata);
    if (avs_waitrequest_o !== 1'b0) mismatch("avs_waitrequest_o", avs_waitrequest_o, 0);
  endfunction

  always @(posedge clk_i) begin
    m_in_t   in;
    m_ctrl_t ctl;
    edge_now++;
    ctl = dut_ctl();
    if (rst_ni !== 1'b1) model.async_reset();
    if (armed) begin
      if (rst_ni === 1'b1 && $isunknown(
              {irq_o, avs_readdatavalid_o, avs_readdata_o, pri_in_iso_o,
                                         pri_out_iso_o, pri_pwr_dn_o, sp_pwr_en_o, sp_in_en_o,
                                         sp_in_sel_o, sp_out_en_o, sp_out_sel_o}
          ))
        tb_error("an output is unknown outside reset");
      rules.observe(edge_now - 1, rst_ni !== 1'b1, ctl, model.sq);
      if (!rules_only) compare(ctl);
      log_changes(ctl);
    end
    in.rst_n = rst_ni === 1'b1;
    in.sync = sync_i === 1'b1;
    in.spare_req = 16'(spare_req_i);
    in.spare_fault = 4'(spare_fault_i);
    in.address = avs_address_i;
    in.read = avs_read_i === 1'b1;
    in.write = avs_write_i === 1'b1;
    in.wdata = avs_writedata_i;
    in.be = avs_byteenable_i;
    if (in.read && in.write) tb_error("bench issued a read and a write in one cycle");
    model.step(in);
    if (!in.rst_n) armed = 1;
  end

  // Asynchronous reset: every control at its reset value at once
  always @(negedge rst_ni) begin
    #1;
    // at time 0 the reset synchronizer may start low (random state): no edge
    if (armed && dut_ctl() != m_ctrl_reset())
      tb_error("controls not at reset 1 ns after rst_ni fell");
  end
endmodule
