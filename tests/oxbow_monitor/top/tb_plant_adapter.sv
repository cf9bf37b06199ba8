// tb_plant_adapter: connects the C plant to the DUT's instrument pins.
// After every falling edge it answers comp_i (random while the comparator
// settles after a change of sw/beta/S/SM), dm_finish_i and dm_code_i, and
// it plans what each channel presents in its next slot.
module tb_plant_adapter
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"

  // Latest finish of a planned delay measurement: 1,200 cycles, or less when
  // the timeout is shorter, so that the finish is seen by DM_TIMEOUT_MAX
  localparam int FINISH_MAX = (1200 < int'(DM_TIMEOUT_MAX - SYNC_LAT)) ? 1200 :
      int'(DM_TIMEOUT_MAX - SYNC_LAT);
  localparam int INSTR_W = NUM_CH + DAC_BITS + 4;

  typedef struct {
    int frame;
    int ch;
    int mode;
    int finish_cyc;
    int code;
  } delay_special_t;

  plan_mode_e plan_mode;
  int plant_fault[NUM_CH];
  logic [INSTR_W-1:0] instr_prev;
  int comp_unsettled;
  int dm_cyc[NUM_CH];
  // delay_codes: the code of each (frame, channel) in order, and the specials
  int dly_codes[$];
  int dly_code_frames;
  delay_special_t dly_specials[$];
  // corner_search: offset and fault of each corner, two frames per round
  real corner_uv[$];
  int corner_fault[$];

  // Code planned for channel ch in frame 'frame' of the code list
  function automatic int dly_code_at(int frame, int ch);
    int idx;
    idx = (frame - 1) * int'(NUM_CH) + ch;
    idx = idx % dly_codes.size();
    return dly_codes[idx];
  endfunction

  function automatic void set_fault(int ch, int fault);
    oxm_plant_set_fault(ch, fault);
    plant_fault[ch] = fault;
  endfunction

  function automatic void random_delay(int ch);
    oxm_plant_set_delay(ch, DM_NORMAL, rnd_range(1, FINISH_MAX), rnd_range(0, TDC_FULL));
  endfunction

  function automatic void reset_plan(int seed);
    plan_mode = PLAN_NONE;
    oxm_plant_reset(seed);
  endfunction

  // What channel ch presents in frame next_frame
  function automatic void plan_channel(int ch, int next_frame);
    real offset;
    int  code;
    int  idx;
    case (plan_mode)
      PLAN_UNIFORM: begin
        offset = rnd_real(range_lo_uv(CFG), range_hi_uv(CFG));
        if (rnd32() & 1) offset = -offset;
        oxm_plant_set_offset(ch, offset);
        random_delay(ch);
      end
      PLAN_DELAY_CODES: begin
        if (next_frame >= 1 && next_frame <= dly_code_frames) begin
          // Each channel a different code per frame, in the list's order
          code = dly_code_at(next_frame, ch);
          oxm_plant_set_delay(ch, DM_NORMAL, rnd_range(1, FINISH_MAX), code);
        end else begin
          random_delay(ch);
        end
        foreach (dly_specials[idx_sp]) begin
          if (dly_specials[idx_sp].frame == next_frame && dly_specials[idx_sp].ch == ch)
            oxm_plant_set_delay(ch, dly_specials[idx_sp].mode, dly_specials[idx_sp].finish_cyc,
                                dly_specials[idx_sp].code);
        end
      end
      PLAN_CORNERS: begin
        idx = ((next_frame - 1) / 2) * NUM_CH + ch;
        if (next_frame >= 1 && idx < corner_uv.size()) begin
          oxm_plant_set_offset(ch, corner_uv[idx]);
          set_fault(ch, corner_fault[idx]);
        end
      end
      default: ;
    endcase
  endfunction

  // Slot events of the plant: one frame of drift at slot 0's connect, and
  // the channel's next slot planned once its records are pushed
  function automatic void slot_edge(int slot_k, int slot_c, int frame_num);
    if (slot_c == C_CONNECT && slot_k == 0) oxm_plant_frame();
    if (slot_c == C_PUSH_DLY + 1) plan_channel(slot_k, frame_num + 1);
  endfunction

  // Instrument inputs for the next edge
  function automatic void drive_plant();
    logic [INSTR_W-1:0] instr;
    logic [NUM_CH-1:0] finish;
    int ch;
    instr = {dif.sw_o, dif.dac_beta_o, dif.dac_sign_o, dif.sm_o};
    if (instr != instr_prev) comp_unsettled = COMP_UNSETTLED_EDGES;
    instr_prev = instr;
    if (comp_unsettled > 0) begin
      dif.comp_i = oxm_plant_random_bit() != 0;
      comp_unsettled--;
    end else begin
      dif.comp_i = oxm_plant_comp(int'(dif.sw_o), int'(dif.dac_beta_o), int'(dif.dac_sign_o),
                                  int'(dif.sm_o)) != 0;
    end
    for (ch = 0; ch < NUM_CH; ch++) begin
      if (dif.dm_en_o[ch]) dm_cyc[ch]++;
      else dm_cyc[ch] = 0;
      finish[ch] = oxm_plant_dm_finish(ch, int'(dif.dm_en_o[ch]), dm_cyc[ch]) != 0;
      dif.dm_code_i[ch] = TDC_TAPS'(oxm_plant_dm_code(ch, int'(finish[ch])));
    end
    dif.dm_finish_i = finish;
  endfunction

  initial begin
    plan_mode = PLAN_NONE;
    comp_unsettled = COMP_UNSETTLED_EDGES;
    instr_prev = '0;
    dif.comp_i = 1'b0;
    dif.dm_finish_i = '0;
    dif.dm_code_i = '0;
  end

endmodule
