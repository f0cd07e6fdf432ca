  // Test plan cover points, included in lth_tb_top after the test layer
  //
  // Port values are sampled on the rising edge, where they equal what the
  // monitor sees. Testbench state that the monitor updates on that edge
  // (commits, the active configuration) is sampled on the falling edge.

  localparam int COVER_FIELDS = 14;

  covergroup lth_cover_config with function sample (int modulation, bit joint, int n1, int n2);
    format_cp: coverpoint modulation {bins qam16 = {0}; bins qam32 = {1}; bins qam64 = {2};
                                      bins qam128 = {3};}
    joint_cp: coverpoint joint {bins off = {0}; bins on = {1};}
    format_joint: cross format_cp, joint_cp;
    n1_cp: coverpoint n1 {bins smallest = {1}; bins middle = {[3 : NMAX1 - 2]};
                          bins largest = {NMAX1};}
    n2_cp: coverpoint n2 {bins smallest = {1}; bins middle = {[3 : NMAX2 - 2]};
                          bins largest = {NMAX2};}
  endgroup

  covergroup lth_cover_commit_field with function sample (int field);
    field_cp: coverpoint field {
      bins modulation = {0}; bins joint = {1}; bins trk_en = {2}; bins n1 = {3};
      bins n2 = {4}; bins spacing = {5}; bins rshift = {6}; bins ki = {7}; bins kp = {8};
      bins preload = {9}; bins lock_thr = {10}; bins vote = {11}; bins weight = {12};
      bins pilot_seq = {13};
    }
  endgroup

  covergroup lth_cover_gap with function sample (int length, bit split);
    length_cp: coverpoint length {bins one = {1}; bins several = {[2 : 60]};
                                  bins over_60 = {[61 : $]};}
    split_cp: coverpoint split {bins window_split = {1};}
  endgroup

  covergroup lth_cover_pilot with function sample (int spacing);
    spacing_cp: coverpoint spacing {bins every_16 = {16}; bins every_64 = {64};
                                    bins every_256 = {256};}
  endgroup

  covergroup lth_cover_slip with function sample (int turns);
    turns_cp: coverpoint turns {bins plus_1 = {1}; bins plus_2 = {2}; bins minus_1 = {-1};}
  endgroup

  covergroup lth_cover_symbol with function sample (bit zero, bit saturated);
    zero_cp: coverpoint zero {bins zero = {1};}
    saturated_cp: coverpoint saturated {bins saturated = {1};}
  endgroup

  covergroup lth_cover_wrap with function sample (int direction);
    direction_cp: coverpoint direction {bins up_through_pi = {1}; bins down_through_pi = {-1};}
  endgroup

  covergroup lth_cover_corner with function sample (int point);
    point_cp: coverpoint point {bins qam32_wide_re = {1}; bins qam32_wide_im = {2};
                                bins qam128_wide_re = {3}; bins qam128_wide_im = {4};}
  endgroup

  covergroup lth_cover_irq with function sample (int source);
    source_cp: coverpoint source {bins slip = {0}; bins trk_sat = {1}; bins trk_unlock = {2};
                                  bins cnt_sat = {3}; bins pilot_dense = {4};}
  endgroup

  covergroup lth_cover_apb_error with function sample (int kind);
    kind_cp: coverpoint kind {bins misaligned = {0}; bins partial_strobe = {1};
                              bins read_only = {2}; bins illegal_value = {3}; bins unmapped = {4};
                              bins in_reset = {5};}
  endgroup

  lth_cover_config cover_config = new;
  lth_cover_commit_field cover_commit_field = new;
  lth_cover_gap cover_gap = new;
  lth_cover_pilot cover_pilot = new;
  lth_cover_slip cover_slip = new;
  lth_cover_symbol cover_symbol = new;
  lth_cover_wrap cover_wrap = new;
  lth_cover_corner cover_corner = new;
  lth_cover_irq cover_irq = new;
  lth_cover_apb_error cover_apb_error = new;

  // Sampling state
  int cover_idle;
  int cover_last_gap;
  bit cover_seen_beat;
  longint cover_symbol_index;
  longint cover_last_pilot;
  int cover_commits_seen;
  cfg_t cover_active_before;
  int cover_out_mod_q[$];
  bit cover_phase_valid;
  logic [1:0][13:0] cover_last_phase;

  function automatic bit cover_field_changed(cfg_t a, cfg_t b, int field);
    case (field)
      0: return a.modulation != b.modulation;
      1: return a.joint != b.joint;
      2: return a.trk_en != b.trk_en;
      3: return a.n1 != b.n1;
      4: return a.n2 != b.n2;
      5: return a.spacing != b.spacing;
      6: return a.rshift != b.rshift;
      7: return a.ki != b.ki;
      8: return a.kp != b.kp;
      9: return a.preload != b.preload;
      10: return a.lock_thr != b.lock_thr;
      11: return a.vote != b.vote;
      12: return a.weight != b.weight;
      default: return a.pilot_seq != b.pilot_seq;
    endcase
  endfunction

  // Kind of an APB error, or -1 when the transfer should complete
  function automatic int cover_apb_kind(bit write, logic [11:0] addr, logic [31:0] data,
                                        logic [3:0] strb);
    if (addr[1:0] != 2'b00) return 0;
    if (!reg_mapped(addr)) return 4;
    if (!write) return -1;
    if (strb != 4'b1111) return 1;
    if (reg_read_only(addr)) return 2;
    if (!write_legal(addr, data)) return 3;
    return -1;
  endfunction

  // Corner decision of 32QAM or 128QAM, 0 for any other point
  function automatic int cover_corner_point(int modulation, int level_re, int level_im);
    int mag_re;
    int mag_im;
    mag_re = (level_re < 0) ? -level_re : level_re;
    mag_im = (level_im < 0) ? -level_im : level_im;
    if (modulation == 1 && mag_re == 5 && mag_im == 3) return 1;
    if (modulation == 1 && mag_re == 3 && mag_im == 5) return 2;
    if (modulation == 3 && mag_re == 11 && mag_im == 7) return 3;
    if (modulation == 3 && mag_re == 7 && mag_im == 11) return 4;
    return 0;
  endfunction

  // Ports
  always @(posedge clk) begin
    bit zero;
    bit saturated;
    int kind;
    if (!rst_n) begin
      cover_seen_beat = 0;
      cover_idle = 0;
      cover_last_gap = 0;
      cover_symbol_index = 0;
      cover_last_pilot = -1;
      cover_phase_valid = 0;

      // access phases refused in reset
      if (psel && penable && pready && pslverr) cover_apb_error.sample(5);
    end else begin
      // gaps between accepted beats
      if (in_valid) begin
        if (cover_seen_beat && cover_idle > 0) cover_gap.sample(cover_idle, cover_last_gap > 0);
        cover_last_gap = cover_seen_beat ? cover_idle : 0;
        cover_seen_beat = 1;
        cover_idle = 0;
      end else begin
        cover_idle++;
      end

      // input symbols and pilot spacing of polarization 0
      if (in_valid) begin
        zero = 0;
        saturated = 0;
        for (int p = 0; p < 2; p++) begin
          for (int i = 0; i < LANES; i++) begin
            if (in_sym[p][i].re == 0 && in_sym[p][i].im == 0) zero = 1;
            if (in_sym[p][i].re inside {10'sd511, -10'sd512} ||
                in_sym[p][i].im inside {10'sd511, -10'sd512})
              saturated = 1;
          end
        end
        if (zero || saturated) cover_symbol.sample(zero, saturated);
        for (int i = 0; i < LANES; i++) begin
          if (in_pilot[0][i]) begin
            if (cover_last_pilot >= 0) cover_pilot.sample(int'(cover_symbol_index - cover_last_pilot));
            cover_last_pilot = cover_symbol_index;
          end
          cover_symbol_index++;
        end
      end

      // phase from lane LANES-1 of one output beat to lane 0 of the next
      if (out_valid) begin
        for (int p = 0; p < 2; p++) begin
          if (cover_phase_valid && cover_last_phase[p][13:12] == 2'b01 &&
              out_phase[p][0][13:12] == 2'b10)
            cover_wrap.sample(1);
          if (cover_phase_valid && cover_last_phase[p][13:12] == 2'b10 &&
              out_phase[p][0][13:12] == 2'b01)
            cover_wrap.sample(-1);
          cover_last_phase[p] = out_phase[p][LANES-1];
        end
        cover_phase_valid = 1;
      end

      // APB errors, and interrupt sources seen in STATUS with irq asserted
      if (psel && penable) begin
        kind = cover_apb_kind(pwrite, paddr, pwdata, pstrb);
        if (kind >= 0 && pslverr) cover_apb_error.sample(kind);
        if (!pwrite && paddr == ADDR_STATUS && !pslverr && irq) begin
          for (int b = 0; b < 5; b++) begin
            if (prdata[b] && irq_mask[b]) cover_irq.sample(b);
          end
        end
      end
    end
  end

  // Testbench state after the monitor has run
  always @(negedge clk) begin
    if (!rst_n) begin
      cover_out_mod_q.delete();
    end else begin
      if (commits_taken != cover_commits_seen) begin
        cover_config.sample(active.modulation, active.joint[0], active.n1, active.n2);
        for (int f = 0; f < COVER_FIELDS; f++) begin
          if (cover_field_changed(cover_active_before, active, f)) cover_commit_field.sample(f);
        end
      end
      if (in_valid) cover_out_mod_q.push_back(active.modulation);
      if (out_valid && cover_out_mod_q.size() > 0) begin
        int modulation;
        int point;
        modulation = cover_out_mod_q.pop_front();
        if (modulation == 1 || modulation == 3) begin
          for (int p = 0; p < 2; p++) begin
            for (int i = 0; i < LANES; i++) begin
              point = cover_corner_point(modulation, int'(out_dec[p][i].re),
                                         int'(out_dec[p][i].im));
              if (point != 0) cover_corner.sample(point);
            end
          end
        end
      end
    end
    cover_commits_seen = commits_taken;
    cover_active_before = active;

    // slips injected by the plant's laser
    if (tests != null && tests.laser != null) begin
      while (tests.laser.injected.size() > 0) cover_slip.sample(tests.laser.injected.pop_front());
    end
  end
