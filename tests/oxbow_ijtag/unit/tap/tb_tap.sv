// tb_tap: unit bench of the IEEE 1149.1 controller (doc/oxbow_ijtag.rst
// section 5) at two configurations (IR_W = 4 with the default IDCODE, IR_W = 6
// with another), against a reference of the 16-state table written here:
// random TMS/TDI walks with resets at random points; every client-port
// decode after each rising edge and TDO/TDO_EN after each falling edge.
module tb_tap;

  localparam logic [31:0] IDC_A = 32'h1168_7001;
  localparam logic [31:0] IDC_B = 32'h8765_4321;

  int n_err = 0;
  int seed = 1;
  task automatic err(string msg);
    n_err++;
    if (n_err < 30) $display("ERROR: %0t: %s", $realtime, msg);
  endtask

  logic tck = 0;
  logic rst_n = 1;
  logic tms = 1;
  logic tdi = 0;
  logic net_so = 0;
  logic [1:0] tdo, tdo_en, sel, cap, shf, upd, srst;

  oxbow_ijtag_tap #(
      .IR_W  (4),
      .IDCODE(IDC_A)
  ) u_tap4 (
      .tck_i(tck),
      .rst_ni(rst_n),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo[0]),
      .tdo_en_o(tdo_en[0]),
      .net_so_i(net_so),
      .select_o(sel[0]),
      .capture_en_o(cap[0]),
      .shift_en_o(shf[0]),
      .update_en_o(upd[0]),
      .scan_reset_o(srst[0])
  );

  oxbow_ijtag_tap #(
      .IR_W  (6),
      .IDCODE(IDC_B)
  ) u_tap6 (
      .tck_i(tck),
      .rst_ni(rst_n),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo[1]),
      .tdo_en_o(tdo_en[1]),
      .net_so_i(net_so),
      .select_o(sel[1]),
      .capture_en_o(cap[1]),
      .shift_en_o(shf[1]),
      .update_en_o(upd[1]),
      .scan_reset_o(srst[1])
  );

  // Reference (5.1 table, 5.2 IR and data registers, 5.3 TDO)
  localparam int TLR = 15, IDLE = 12, SEL_DR = 7, CAP_DR = 6, SH_DR = 2, EX1_DR = 1, PA_DR = 3;
  localparam int EX2_DR = 0, UPD_DR = 5, SEL_IR = 4, CAP_IR = 14, SH_IR = 10, EX1_IR = 9;
  localparam int PA_IR = 11, EX2_IR = 8, UPD_IR = 13;

  function automatic int nxt(int s, bit t);
    case (s)
      TLR: return t ? TLR : IDLE;
      IDLE: return t ? SEL_DR : IDLE;
      SEL_DR: return t ? SEL_IR : CAP_DR;
      CAP_DR: return t ? EX1_DR : SH_DR;
      SH_DR: return t ? EX1_DR : SH_DR;
      EX1_DR: return t ? UPD_DR : PA_DR;
      PA_DR: return t ? EX2_DR : PA_DR;
      EX2_DR: return t ? UPD_DR : SH_DR;
      UPD_DR: return t ? SEL_DR : IDLE;
      SEL_IR: return t ? TLR : CAP_IR;
      CAP_IR: return t ? EX1_IR : SH_IR;
      SH_IR: return t ? EX1_IR : SH_IR;
      EX1_IR: return t ? UPD_IR : PA_IR;
      PA_IR: return t ? EX2_IR : PA_IR;
      EX2_IR: return t ? UPD_IR : SH_IR;
      UPD_IR: return t ? SEL_DR : IDLE;
      default: return TLR;
    endcase
  endfunction

  int st[2];
  bit [7:0] ir_sh[2], ir_upd[2];
  bit [31:0] dr_sh[2];
  bit exp_tdo[2], exp_en[2];
  int irw[2];
  bit [31:0] idc[2];
  int cov[16][2];

  function automatic int instr(int i);
    if (ir_upd[i] == 8'd1) return 1;
    if (ir_upd[i] == 8'd2) return 2;
    return 0;
  endfunction

  function automatic void ref_reset();
    for (int i = 0; i < 2; i++) begin
      st[i] = TLR;
      ir_upd[i] = 1;
      exp_tdo[i] = 0;
      exp_en[i] = 0;
    end
  endfunction

  function automatic void ref_rise(bit t, bit d, bit so);
    for (int i = 0; i < 2; i++) begin
      case (st[i])
        TLR: ir_upd[i] = 1;
        CAP_IR: ir_sh[i] = 8'h01;
        SH_IR: begin
          ir_sh[i] = ir_sh[i] >> 1;
          ir_sh[i][irw[i]-1] = d;
        end
        UPD_IR: ir_upd[i] = ir_sh[i] & 8'((1 << irw[i]) - 1);
        CAP_DR: dr_sh[i] = (instr(i) == 1) ? idc[i] : 32'h0;
        SH_DR: begin
          if (instr(i) == 1) dr_sh[i] = {d, dr_sh[i][31:1]};
          else dr_sh[i][0] = d;  // BYPASS; the network shifts itself
        end
        default: ;
      endcase
      cov[st[i]][t] += (i == 0);
      st[i] = nxt(st[i], t);
    end
  endfunction

  function automatic void ref_fall(bit so);
    for (int i = 0; i < 2; i++) begin
      exp_en[i]  = (st[i] == SH_IR || st[i] == SH_DR);
      exp_tdo[i] = 0;
      if (st[i] == SH_IR) exp_tdo[i] = ir_sh[i][0];
      if (st[i] == SH_DR) exp_tdo[i] = (instr(i) == 2) ? so : dr_sh[i][0];
    end
  endfunction

  task automatic check_decodes();
    for (int i = 0; i < 2; i++) begin
      if (cap[i] !== (st[i] == CAP_DR))
        err($sformatf("tap%0d capture_en_o in state %0h", i, st[i]));
      if (shf[i] !== (st[i] == SH_DR)) err($sformatf("tap%0d shift_en_o in state %0h", i, st[i]));
      if (upd[i] !== (st[i] == UPD_DR)) err($sformatf("tap%0d update_en_o in state %0h", i, st[i]));
      if (srst[i] !== (st[i] == TLR)) err($sformatf("tap%0d scan_reset_o in state %0h", i, st[i]));
      if (sel[i] !== (instr(i) == 2))
        err($sformatf("tap%0d select_o %b with IR 0x%0h", i, sel[i], ir_upd[i]));
    end
  endtask

  task automatic check_tdo();
    for (int i = 0; i < 2; i++) begin
      if (tdo_en[i] !== exp_en[i])
        err($sformatf("tap%0d tdo_en_o %b in state %0h", i, tdo_en[i], st[i]));
      if (tdo[i] !== exp_tdo[i])
        err($sformatf("tap%0d tdo_o %b expected %b in state %0h", i, tdo[i], exp_tdo[i], st[i]));
    end
  endtask

  task automatic cycle(bit t, bit d);
    bit so;
    tms = t;
    tdi = d;
    #(10ns);
    so  = net_so;
    tck = 1;
    ref_rise(t, d, so);
    #(1ns);
    check_decodes();
    net_so = 1'($urandom);  // the network's scan_out changes after the rising edge
    so = net_so;
    #(9ns);
    tck = 0;
    ref_fall(so);
    #(1ns);
    check_tdo();
  endtask

  initial begin
    int tms_pct;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    irw[0] = 4;
    irw[1] = 6;
    idc[0] = IDC_A;
    idc[1] = IDC_B;
    ref_reset();
    #(1ps);
    rst_n = 0;
    #(25ns);
    if (tdo !== 2'b00 || tdo_en !== 2'b00) err("TDO/TDO_EN not 0 in reset");
    rst_n = 1;
    for (int i = 0; i < 60000; i++) begin
      // bias towards long shifts now and then, and favour IR codes 1 and 2
      tms_pct = (i / 500) % 3 == 0 ? 15 : 45;
      cycle(1'($urandom_range(99) < tms_pct), (i / 700) % 2 ? 1'($urandom) : 1'(i % 3 == 0));
      if ($urandom_range(999) == 0) begin
        // reset at a random point, TCK low: asynchronous
        rst_n = 0;
        #(1ns);
        ref_reset();
        check_tdo();
        check_decodes();
        #(15ns);
        rst_n = 1;
      end
    end
    for (int s = 0; s < 16; s++)
    for (int b = 0; b < 2; b++)
    if (cov[s][b] == 0) err($sformatf("state %0h TMS %0d never taken", s, b));
    if (n_err == 0) $display("TEST PASSED: tap (60000 TCK cycles, 32 transitions, two IR widths)");
    else $display("TEST FAILED: tap (%0d errors)", n_err);
    $finish;
  end

endmodule
