// tb_stream_sink: Avalon-ST sink of the top bench (readyLatency 0).
// Ready follows the test's mode: always, never, random with a percentage, or
// throttled in on/off windows; every accepted beat goes to the scoreboard.
module tb_stream_sink
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"
  `include "oxbow_assert.svh"

  localparam time CLK_PERIOD = 20ns;

  sink_mode_e sink_mode;
  int sink_pct;
  int sink_on;
  int sink_off;
  int sink_phase;

  function automatic logic sink_ready();
    case (sink_mode)
      SINK_ALWAYS: return 1'b1;
      SINK_NEVER: return 1'b0;
      SINK_RANDOM: return int'(rnd32() % 100) < sink_pct;
      SINK_THROTTLED: begin
        sink_phase++;
        if (sink_phase >= sink_on + sink_off) sink_phase = 0;
        return sink_phase < sink_on;
      end
      default: return 1'b1;
    endcase
  endfunction

  // Ready for the next edge; a beat valid now and ready then is accepted.
  // No beat counts while reset is asserted or requested for that edge.
  function automatic void drive_ready(bit reset_next);
    logic ready;
    ready = sink_ready();
    if (dif.aso_valid_o && ready && dif.rst_ni && !reset_next)
      u_sb.accept_record(record_t'(dif.aso_data_o));
    dif.aso_ready_i = ready;
  endfunction

  // Accept everything until the FIFO of the model and the bus are empty
  task automatic drain(int max_cycles);
    int waited;
    sink_mode = SINK_ALWAYS;
    waited = 0;
    while ((dif.aso_valid_o || oxm_ref_fifo_count() != 0) && waited < max_cycles) begin
      #(CLK_PERIOD);
      waited++;
    end
  endtask

  // ------------------------------------------- Avalon-ST protocol checks --
  `OXB_ASSERT_NEXT(a_st_valid_held, dif.aso_valid_o && !dif.aso_ready_i, dif.aso_valid_o,
                   dif.clk_i, dif.checks_on)
  `OXB_ASSERT_NEXT(a_st_data_held, dif.aso_valid_o && !dif.aso_ready_i, $stable(dif.aso_data_o),
                   dif.clk_i, dif.checks_on)

  initial begin
    sink_mode = SINK_ALWAYS;
    sink_pct = 100;
    dif.aso_ready_i = 1'b1;
  end

endmodule
