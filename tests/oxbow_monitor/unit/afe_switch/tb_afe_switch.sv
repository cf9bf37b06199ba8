// tb_afe_switch: self-checking unit testbench of oxbow_afe_switch. Drives
// frames of slots on a generated timebase with random channel masks and checks
// the switch, delay-monitor enable and slot-strobe edges against the schedule.
module tb_afe_switch #(
    parameter int unsigned NUM_CH      = 16,
    parameter int unsigned DAC_BITS    = 10,
    parameter int unsigned SETTLE_CYC  = 16,
    parameter int unsigned SM_SETTINGS = 4
);
  import oxbow_monitor_pkg::*;
  import oxbow_unit_tb_pkg::*;

  localparam unit_sched_t SCHED = unit_sched(NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned SLOT_CYC = SCHED.slot_cyc;

  localparam int unsigned CLK_HALF = 10;
  localparam int unsigned DRIVE_DELAY = 1;
  localparam longint unsigned WATCHDOG_CYC = 3_000_000;
  localparam int unsigned DEFAULT_FRAMES = 40;
  localparam int unsigned MAX_GAP_CYC = 40;
  localparam int unsigned MAX_ERRORS_SHOWN = 20;

  logic                         clk;
  logic                         rst_n;
  timebase_t                    tb_drive;
  cfg_t                         cfg_drive;
  logic            [NUM_CH-1:0] sw;
  logic            [NUM_CH-1:0] dm_en;
  logic                         slot_strobe;

  int unsigned                  seed;
  int unsigned                  errors;
  longint unsigned              cycles;
  int unsigned                  connects_seen;
  int unsigned                  connects_checked;
  int unsigned                  sw_rises;
  int unsigned                  dm_rises;
  bit                           dont_care_zero;
  bit                           checking;

  // Expected outputs after the last edge, from the schedule of spec 4.2.
  logic            [NUM_CH-1:0] exp_sw;
  logic            [NUM_CH-1:0] exp_dm_en;
  logic                         exp_strobe;

  // Parameters of the unit, passed once the RTL units take them

  oxbow_afe_switch #(
      .NUM_CH(NUM_CH)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tb_i         (tb_drive),
      .cfg_i        (cfg_drive),
      .sw_o         (sw),
      .dm_en_o      (dm_en),
      .slot_strobe_o(slot_strobe)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  task automatic report_error(input string what);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR @%0t cycle %0d: %s", $time, cycles, what);
    end
  endtask

  // The timebase comes from oxbow_unit_tb_pkg. Fields that it leaves
  // undefined (slot fields outside a slot, step fields outside the search
  // phase) are random unless +tb_dc_zero.

  // Reference and checks. At each falling edge the inputs still hold the
  // values sampled at the rising edge just passed, so the expected register
  // values after that edge follow from them.
  always @(negedge clk) begin
    if (checking) check_edge();
  end

  task automatic check_edge();
    cycles++;
    if (cycles > WATCHDOG_CYC) begin
      $display("ERROR: watchdog expired after %0d cycles", cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      exp_sw     = '0;
      exp_dm_en  = '0;
      exp_strobe = 1'b0;
    end else begin
      exp_strobe = tb_drive.in_slot && tb_drive.connect;
      if (tb_drive.in_slot && tb_drive.connect) begin
        exp_sw    = '0;
        exp_dm_en = '0;
        exp_sw[tb_drive.slot_idx] = cfg_drive.ofs_mask[tb_drive.slot_idx];
        exp_dm_en[tb_drive.slot_idx] = cfg_drive.dly_mask[tb_drive.slot_idx];
        connects_seen++;
      end else if (tb_drive.in_slot && tb_drive.disconnect) begin
        exp_sw    = '0;
        exp_dm_en = '0;
      end
    end
    if (sw !== exp_sw) begin
      report_error($sformatf("sw_o = %h, expected %h", sw, exp_sw));
    end
    if (dm_en !== exp_dm_en) begin
      report_error($sformatf("dm_en_o = %h, expected %h", dm_en, exp_dm_en));
    end
    if (slot_strobe !== exp_strobe) begin
      report_error($sformatf("slot_strobe_o = %b, expected %b", slot_strobe, exp_strobe));
    end
    if (!$onehot0(sw)) begin
      report_error($sformatf("sw_o has more than one bit set: %h", sw));
    end
    if (!$onehot0(dm_en)) begin
      report_error($sformatf("dm_en_o has more than one bit set: %h", dm_en));
    end
    if (exp_strobe && slot_strobe === 1'b1) begin
      connects_checked++;
    end
    if (tb_drive.in_slot && tb_drive.connect && rst_n) begin
      if (exp_sw != '0) sw_rises++;
      if (exp_dm_en != '0) dm_rises++;
    end
  endtask

  // Inputs change just after the falling edge, after the checks above.
  task automatic tick();
    @(negedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic idle_cycles(input int unsigned count);
    repeat (count) begin
      tick();
      tb_drive = idle_timebase(SCHED, !dont_care_zero);
    end
  endtask

  function automatic cfg_t random_cfg();
    cfg_t cfg;
    cfg.filter       = filter_e'($urandom_range(3));
    cfg.frame_period = SPEC_PERIOD_W'($urandom());
    cfg.ofs_mask     = NUM_CH'($urandom());
    cfg.dly_mask     = NUM_CH'($urandom());
    cfg.recal_mask   = NUM_CH'($urandom());
    cfg.trim_limit   = DAC_BITS'($urandom());
    cfg.dm_timeout   = $urandom();  // every bit of the field
    cfg.floor_code   = DAC_BITS'($urandom());
    cfg.sm_table     = (SM_SETTINGS * 3)'($urandom());
    case ($urandom_range(
        5
    ))
      0: begin
        cfg.ofs_mask = '1;
        cfg.dly_mask = '1;
      end
      1: begin
        cfg.ofs_mask = '0;
        cfg.dly_mask = '0;
      end
      default: ;
    endcase
    return cfg;
  endfunction

  // Reset asserted asynchronously at an arbitrary point of slot cycle
  // abort_cyc: the outputs must be 0 at once.
  task automatic run_slot(input int unsigned slot, input int abort_cyc);
    for (int unsigned cyc = 0; cyc < SLOT_CYC; cyc++) begin
      tick();
      tb_drive = slot_timebase(SCHED, slot, cyc, !dont_care_zero);
      if (int'(cyc) == abort_cyc) begin
        // An arbitrary point between two edges
        if ($urandom_range(1)) #(CLK_HALF / 2);
        else #(CLK_HALF + CLK_HALF / 2);
        rst_n = 1'b0;
        #(DRIVE_DELAY);
        if (sw !== '0 || dm_en !== '0 || slot_strobe !== 1'b0) begin
          report_error("outputs not 0 at once when reset asserts");
        end
        // The unit's reset comes from the reset synchronizer, so it spans at
        // least one rising edge and releases between edges.
        tb_drive = idle_timebase(SCHED, !dont_care_zero);
        idle_cycles($urandom_range(2, 5));
        rst_n = 1'b1;
        return;
      end
    end
  endtask

  // One frame: consecutive slots from first_slot, masks changed only in the
  // gap before the frame, as the active bank does.
  task automatic run_frame(input int unsigned first_slot, input int unsigned slot_count,
                           input bit with_reset);
    int abort_slot;
    int abort_cyc;
    abort_slot = with_reset ? int'($urandom_range(slot_count - 1)) : -1;
    abort_cyc  = int'($urandom_range(SLOT_CYC - 1));
    idle_cycles($urandom_range(1, MAX_GAP_CYC));
    cfg_drive = random_cfg();
    idle_cycles($urandom_range(1, MAX_GAP_CYC));
    for (int unsigned slot_num = 0; slot_num < slot_count; slot_num++) begin
      if (int'(slot_num) == abort_slot) begin
        run_slot(first_slot + slot_num, abort_cyc);
        return;
      end
      run_slot(first_slot + slot_num, -1);
    end
  endtask

  initial begin
    int unsigned frames;
    int unsigned first_slot;
    int unsigned slot_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = DEFAULT_FRAMES;
    dont_care_zero = $test$plusargs("tb_dc_zero");
    void'($urandom(seed));
    $display("tb_afe_switch: seed %0d, %0d frames", seed, frames);
    errors = 0;
    cycles = 0;
    checking = 1'b0;
    rst_n = 1'b1;
    tb_drive = idle_timebase(SCHED, !dont_care_zero);
    cfg_drive = random_cfg();
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    checking = 1'b1;
    idle_cycles(3);
    rst_n = 1'b1;
    // Full frames of every slot, all enabled, then all disabled.
    cfg_drive.ofs_mask = '1;
    cfg_drive.dly_mask = '1;
    for (int unsigned slot = 0; slot < NUM_CH; slot++) run_slot(slot, -1);
    cfg_drive.ofs_mask = '0;
    cfg_drive.dly_mask = '0;
    for (int unsigned slot = 0; slot < NUM_CH; slot++) run_slot(slot, -1);
    // Random frames of random length, some with a reset in operation.
    for (int unsigned frame = 0; frame < frames; frame++) begin
      first_slot = $urandom_range(NUM_CH - 1);
      slot_count = $urandom_range(1, NUM_CH - first_slot);
      run_frame(first_slot, slot_count, ($urandom_range(4) == 0));
    end
    idle_cycles(10);
    $display("connect edges %0d, strobes checked %0d, sw_o rises %0d, dm_en_o rises %0d",
             connects_seen, connects_checked, sw_rises, dm_rises);
    if (connects_checked == 0 || sw_rises == 0 || dm_rises == 0) begin
      report_error("stimulus produced no connect, switch or enable edge");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1, "tb_afe_switch failed");
    end
  end

endmodule
