// Time base. Local time runs freely at the configured rate and is never
// stepped; cluster time is local time plus an offset that changes at most
// once per integration cycle, at the middle of the cycle. The step is
// armed at the cycle start and published to the port time copies with
// the local time at which it takes effect, so the ports switch offsets on
// their own at exactly the same local time as the core.
module als_tbase (
    clk,
    rst_n,
    cfg_tb_rate,
    cfg_icycle_len,
    cfg_sc_tt_en,
    cfg_tb_corr_valid,
    cfg_tb_corr_offset,
    sync_corr_valid,
    sync_corr_offset,
    sync_load_valid,
    sync_load_offset,
    sync_load_cycle,
    sync_load_start,
    tb_corr_refused_valid,
    tb_corr_refused_source,
    tb_local,
    tb_cluster,
    tb_offset,
    tb_cycle_start,
    tb_cluster_ns,
    tb_cycle_num,
    tb_cycle_pulse,
    tb_smp_toggle,
    tb_smp_local,
    tb_smp_offset,
    tb_smp_offset_next,
    tb_smp_offset_eff,
    tb_smp_rate,
    pos_num,
    pos_ofs,
    pos_start,
    pos_now
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_timing_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [RATE_W-1:0] cfg_tb_rate;
  input wire [31:0] cfg_icycle_len;
  input wire cfg_sc_tt_en;
  input wire cfg_tb_corr_valid;
  input wire [TIME_W-1:0] cfg_tb_corr_offset;
  input wire sync_corr_valid;
  input wire [TIME_W-1:0] sync_corr_offset;
  input wire sync_load_valid;
  input wire [TIME_W-1:0] sync_load_offset;
  input wire [ICYCLE_W-1:0] sync_load_cycle;
  // cycle starts are whole ns, so the fraction of the load start is not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TIME_W-1:0] sync_load_start;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg tb_corr_refused_valid;
  output reg tb_corr_refused_source;
  output wire [TIME_W-1:0] tb_local;
  output wire [TIME_W-1:0] tb_cluster;
  output wire [TIME_W-1:0] tb_offset;
  output wire [TIME_W-1:0] tb_cycle_start;
  output wire [FULL_NS_W-1:0] tb_cluster_ns;
  output wire [ICYCLE_W-1:0] tb_cycle_num;
  output wire tb_cycle_pulse;
  output reg tb_smp_toggle;
  output reg [TIME_W-1:0] tb_smp_local;
  output reg [TIME_W-1:0] tb_smp_offset;
  output reg [TIME_W-1:0] tb_smp_offset_next;
  output reg [TIME_W-1:0] tb_smp_offset_eff;
  output reg [RATE_W-1:0] tb_smp_rate;
  // position for the schedule engine and egress
  output reg [ICYCLE_W-1:0] pos_num;
  output reg [31:0] pos_ofs;
  output reg [LAUNCH_W-1:0] pos_start;
  output reg [LAUNCH_W-1:0] pos_now;

  localparam ACC_LO_W = TB_RATE_INT_W + TB_ACC_FRAC_W;
  localparam ACC_HI_W = FULL_NS_W - TB_RATE_INT_W;
  localparam ACC_DROP_W = TB_ACC_FRAC_W - FRAC_W;
  localparam [5:0] SMP_PERIOD = TB_SAMPLE_PERIOD;

  // Accumulator, low part with the rate, high part with a registered carry
  reg [           ACC_LO_W-1:0] acc_lo;
  reg                           acc_carry;
  reg [           ACC_HI_W-1:0] acc_hi;
  reg [ACC_LO_W-ACC_DROP_W-1:0] acc_lo_d;
  // The 40-bit sum is taken in two halves, the upper one for both carries
  localparam ACC_SPLIT = ACC_LO_W / 2;
  wire [             ACC_SPLIT:0] acc_part_lo =
      {1'b0, acc_lo[ACC_SPLIT-1:0]} + {1'b0, cfg_tb_rate[ACC_SPLIT-1:0]};
  wire [  ACC_LO_W-ACC_SPLIT:0] acc_part_hi0 =
      {1'b0, acc_lo[ACC_LO_W-1:ACC_SPLIT]} + {1'b0, cfg_tb_rate[ACC_LO_W-1:ACC_SPLIT]};
  wire [ACC_LO_W-ACC_SPLIT:0] acc_part_hi1 = acc_part_hi0 + 1'b1;
  wire [ACC_LO_W:0] acc_lo_sum = {
    acc_part_lo[ACC_SPLIT] ? acc_part_hi1 : acc_part_hi0, acc_part_lo[ACC_SPLIT-1:0]
  };

  // the upper 56 bits take the carry, their upper half only when the lower
  // half is all ones
  localparam HI_SPLIT = ACC_HI_W / 2;
  wire [HI_SPLIT-1:0] acc_hi_low_inc = acc_hi[HI_SPLIT-1:0] + 1'b1;
  wire [ACC_HI_W-HI_SPLIT-1:0] acc_hi_top_inc = acc_hi[ACC_HI_W-1:HI_SPLIT] + 1'b1;
  wire acc_hi_low_full = &acc_hi[HI_SPLIT-1:0];
  wire [         ACC_HI_W-1:0] acc_hi_next = !acc_carry ? acc_hi :
      {acc_hi_low_full ? acc_hi_top_inc : acc_hi[ACC_HI_W-1:HI_SPLIT], acc_hi_low_inc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_lo    <= {ACC_LO_W{1'b0}};
      acc_carry <= 1'b0;
      acc_hi    <= {ACC_HI_W{1'b0}};
      acc_lo_d  <= {(ACC_LO_W - ACC_DROP_W) {1'b0}};
    end else begin
      acc_lo    <= acc_lo_sum[ACC_LO_W-1:0];
      acc_carry <= acc_lo_sum[ACC_LO_W];
      acc_hi    <= acc_hi_next;
      acc_lo_d  <= acc_lo[ACC_LO_W-1:ACC_DROP_W];
    end
  end

  // {acc_hi, acc_lo_d} is the accumulator value of the previous cycle, with
  // the fraction cut to 16 bits
  wire [FULL_NS_W+FRAC_W-1:0] loc_full = {acc_hi, acc_lo_d};
  wire [          TIME_W-1:0] loc_short = loc_full[TIME_W-1:0];
  wire [                15:0] loc_top = loc_full[FULL_NS_W+FRAC_W-1-:16];

  // Time line load of the synchronization unit: offset, cycle number and
  // cycle start replaced together, refused while TT is enabled. Crossings
  // are held off until the new offset has reached stage 6.
  localparam LOAD_HOLD_CYCLES = 4'd8;
  reg load_go;
  reg load_refused;
  reg [TIME_W-1:0] load_offset;
  reg [ICYCLE_W-1:0] load_cycle;
  reg [NS_W-1:0] load_start;
  reg [3:0] load_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_go      <= 1'b0;
      load_refused <= 1'b0;
      load_offset  <= {TIME_W{1'b0}};
      load_cycle   <= {ICYCLE_W{1'b0}};
      load_start   <= {NS_W{1'b0}};
      load_hold    <= 4'd0;
    end else begin
      load_go      <= sync_load_valid && !cfg_sc_tt_en;
      load_refused <= sync_load_valid && cfg_sc_tt_en;
      if (sync_load_valid) begin
        load_offset <= sync_load_offset;
        load_cycle  <= sync_load_cycle;
        load_start  <= sync_load_start[TIME_W-1:FRAC_W];
      end
      if (load_go) begin
        load_hold <= LOAD_HOLD_CYCLES;
      end else if (load_hold != 4'd0) begin
        load_hold <= load_hold - 4'd1;
      end
    end
  end

  // Offset state
  reg  [          TIME_W-1:0] off_reg;
  wire                        armed;
  reg  [          TIME_W-1:0] off_next;
  reg  [          TIME_W-1:0] eff_reg;

  // Stage 2: low half of local >= eff
  reg  [          TIME_W-1:0] loc_s2;
  reg  [                15:0] top_s2;
  reg                         borrow_s2;
  wire                        cmp_lo_borrow = loc_short[31:0] < eff_reg[31:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_s2    <= {TIME_W{1'b0}};
      top_s2    <= 16'd0;
      borrow_s2 <= 1'b0;
    end else begin
      loc_s2    <= loc_short;
      top_s2    <= loc_top;
      borrow_s2 <= cmp_lo_borrow;
    end
  end

  // Stage 3: upper half and the offset that applies to this sample
  wire [31:0] cmp_hi = loc_s2[63:32] - eff_reg[63:32] - {31'd0, borrow_s2};
  // The compare takes two stages, so a freshly armed eff is trusted only
  // from the third cycle on.
  reg armed_s2;
  reg armed_s3;
  wire apply_now = armed && armed_s3 && cmp_hi < 32'h8000_0000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_s2 <= 1'b0;
      armed_s3 <= 1'b0;
    end else begin
      armed_s2 <= armed && !apply_now;
      armed_s3 <= armed_s2 && armed && !apply_now;
    end
  end
  wire [TIME_W-1:0] off_sample = apply_now ? off_next : off_reg;

  reg [TIME_W-1:0] loc_s3;
  reg [15:0] top_s3;
  reg [TIME_W-1:0] off_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_s3 <= {TIME_W{1'b0}};
      top_s3 <= 16'd0;
      off_s3 <= {TIME_W{1'b0}};
    end else begin
      loc_s3 <= loc_s2;
      top_s3 <= top_s2;
      off_s3 <= off_sample;
    end
  end

  // Stages 4 to 6: cluster = local + offset, split in three adds
  reg [TIME_W-1:0] loc_s4, off_s4;
  reg [15:0] top_s4;
  reg [31:0] clo_s4;
  reg        c_s4;
  reg [TIME_W-1:0] loc_s5, off_s5;
  reg [      15:0] top_s5;
  reg [TIME_W-1:0] clu_s5;
  reg              c_s5;
  reg [TIME_W-1:0] loc_s6, off_s6, clu_s6;
  reg  [15:0] top_s6;
  wire [32:0] add_lo = {1'b0, loc_s3[31:0]} + {1'b0, off_s3[31:0]};
  wire [32:0] add_mid = {1'b0, loc_s4[63:32]} + {1'b0, off_s4[63:32]} + {32'd0, c_s4};
  wire [15:0] add_top = top_s5 + {16{off_s5[TIME_W-1]}} + {15'd0, c_s5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_s4 <= {TIME_W{1'b0}};
      off_s4 <= {TIME_W{1'b0}};
      top_s4 <= 16'd0;
      clo_s4 <= 32'd0;
      c_s4   <= 1'b0;
      loc_s5 <= {TIME_W{1'b0}};
      off_s5 <= {TIME_W{1'b0}};
      top_s5 <= 16'd0;
      clu_s5 <= {TIME_W{1'b0}};
      c_s5   <= 1'b0;
      loc_s6 <= {TIME_W{1'b0}};
      off_s6 <= {TIME_W{1'b0}};
      clu_s6 <= {TIME_W{1'b0}};
      top_s6 <= 16'd0;
    end else begin
      loc_s4 <= loc_s3;
      off_s4 <= off_s3;
      top_s4 <= top_s3;
      clo_s4 <= add_lo[31:0];
      c_s4   <= add_lo[32];
      loc_s5 <= loc_s4;
      off_s5 <= off_s4;
      top_s5 <= top_s4;
      clu_s5 <= {add_mid[31:0], clo_s4};
      c_s5   <= add_mid[32];
      loc_s6 <= loc_s5;
      off_s6 <= off_s5;
      clu_s6 <= clu_s5;
      top_s6 <= add_top;
    end
  end

  assign tb_local      = loc_s6;
  assign tb_offset     = off_s6;
  assign tb_cluster    = clu_s6;
  assign tb_cluster_ns = {top_s6, clu_s6[TIME_W-1:FRAC_W]};

  // Integration cycle tracking
  reg [ICYCLE_W-1:0] cyc_num;
  reg [ICYCLE_W-1:0] cyc_num_inc;
  reg [NS_W-1:0] cyc_start;
  reg [NS_W-1:0] cyc_next;
  reg cyc_next_carry;
  reg cyc_pulse;
  reg [NS_W-1:0] cyc_sum;
  reg [LAUNCH_W-1:0] clu_s7;
  reg [32:0] ofs_start_lo;
  reg [32:0] ofs_next_lo;
  reg [NS_W-33:0] ofs_clu_hi;
  wire [NS_W-1:0] clu_ns_s6 = clu_s6[TIME_W-1:FRAC_W];
  // The crossing compare is made a stage early, on the cluster time that
  // stage 6 is about to take, against the boundary in force and against the
  // one after it, which a crossing in the same cycle loads. A reload of a
  // changed boundary leaves the early compare stale, so no crossing is
  // taken in the cycle after it. Until the first boundary is loaded after
  // reset, no crossing is taken at all.
  wire [NS_W-1:0] clu_ns_s5 = clu_s5[TIME_W-1:FRAC_W];
  //
  // The boundary is kept with the carry of its last step into bit 32
  // still waiting (cyc_next_carry), so a crossing adds the length to the
  // lower 32 bits only. Both compares take that carry as a third term.
  wire [NS_W-1:0] carry_term = {{(NS_W - 33) {1'b0}}, cyc_next_carry, 32'd0};
  wire [NS_W-1:0] after_term = {{(NS_W - 33) {1'b0}}, cyc_next_carry, cfg_icycle_len};
  wire [NS_W-1:0] cross_now_diff = three_sub(clu_ns_s5, cyc_next, carry_term);
  wire [NS_W-1:0] cross_after_diff = three_sub(clu_ns_s5, cyc_next, after_term);

  // a - b - c through one carry-save layer
  function [NS_W-1:0] three_sub;
    input [NS_W-1:0] a;
    input [NS_W-1:0] b;
    input [NS_W-1:0] c;
    reg [NS_W-1:0] xor_part;
    reg [NS_W-2:0] maj_part;
    begin
      xor_part = a ^ ~b ^ ~c;
      maj_part = (a[NS_W-2:0] & ~b[NS_W-2:0]) | (a[NS_W-2:0] & ~c[NS_W-2:0]) |
          (~b[NS_W-2:0] & ~c[NS_W-2:0]);
      three_sub = xor_part + {maj_part, 1'b1} + {{(NS_W - 1) {1'b0}}, 1'b1};
    end
  endfunction
  reg cross_now_q;
  reg boundary_set;
  reg cross_after_q;
  reg reload_moved;
  wire cyc_cross = cyc_pulse ? cross_after_q : cross_now_q;
  wire cyc_take = cyc_cross && !reload_moved && boundary_set && !load_go && load_hold == 4'd0;
  // the boundary after a loaded start
  wire [32:0] load_next_lo = {1'b0, load_start[31:0]} + {1'b0, cfg_icycle_len};
  wire [32:0] start_lo = {1'b0, clu_ns_s6[31:0]} - {1'b0, cyc_start[31:0]};
  wire [32:0] next_lo = {1'b0, clu_ns_s6[31:0]} - {1'b0, cyc_next[31:0]};

  // next boundary after a crossing, and the boundary in force with its
  // waiting carry taken in
  wire [32:0] next_part_lo = {1'b0, cyc_next[31:0]} + {1'b0, cfg_icycle_len};
  wire [NS_W-33:0] next_part_hi = cyc_next[NS_W-1:32] + {{(NS_W - 33) {1'b0}}, cyc_next_carry};
  wire [NS_W-1:0] cyc_next_whole = {next_part_hi, cyc_next[31:0]};

  // start plus length, for a changed length, in two stages
  reg [31:0] sum_part_lo;
  reg sum_part_carry;
  reg [NS_W-33:0] sum_part_hi;
  reg cyc_pulse_d;

  // Outside a crossing the next boundary is reloaded from a registered sum,
  // so the crossing decision selects sums rather than adder inputs. That sum
  // takes two stages and is stale in the two cycles after a crossing, where
  // the boundary holds.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_num        <= {ICYCLE_W{1'b0}};
      cyc_num_inc    <= {{(ICYCLE_W - 1) {1'b0}}, 1'b1};
      cross_now_q    <= 1'b0;
      cyc_next_carry <= 1'b0;
      boundary_set   <= 1'b0;
      cross_after_q  <= 1'b0;
      reload_moved   <= 1'b0;
      cyc_start      <= {NS_W{1'b0}};
      cyc_next       <= {NS_W{1'b0}};
      cyc_pulse      <= 1'b0;
      cyc_sum        <= {NS_W{1'b0}};
      sum_part_lo    <= 32'd0;
      sum_part_carry <= 1'b0;
      sum_part_hi    <= {(NS_W - 32) {1'b0}};
      cyc_pulse_d    <= 1'b0;
      clu_s7         <= {LAUNCH_W{1'b0}};
      ofs_start_lo   <= 33'd0;
      ofs_next_lo    <= 33'd0;
      ofs_clu_hi     <= {(NS_W - 32) {1'b0}};
    end else begin
      clu_s7 <= clu_ns_s6[LAUNCH_W-1:0];
      ofs_start_lo <= start_lo;
      ofs_next_lo <= next_lo;
      ofs_clu_hi <= clu_ns_s6[NS_W-1:32];
      cyc_pulse <= 1'b0;
      cyc_pulse_d <= cyc_pulse;
      {sum_part_carry, sum_part_lo} <= {1'b0, cyc_start[31:0]} + {1'b0, cfg_icycle_len};
      sum_part_hi <= cyc_start[NS_W-1:32];
      cyc_sum <= {sum_part_hi + {{(NS_W - 33) {1'b0}}, sum_part_carry}, sum_part_lo};
      cyc_num_inc <= cyc_take ? cyc_num_inc + 1'b1 : cyc_num_inc;
      cross_now_q <= !cross_now_diff[NS_W-1];
      boundary_set <= cyc_next_whole != cyc_start;
      cross_after_q <= !cross_after_diff[NS_W-1];
      reload_moved <= !cyc_take && !cyc_pulse && !cyc_pulse_d && cyc_sum != cyc_next_whole;
      if (load_go) begin
        cyc_num <= load_cycle;
        cyc_num_inc <= load_cycle + 1'b1;
        cyc_start <= load_start;
        cyc_next <= {load_start[NS_W-1:32], load_next_lo[31:0]};
        cyc_next_carry <= load_next_lo[32];
        cyc_pulse <= 1'b1;
      end else if (cyc_take) begin
        cyc_num <= cyc_num_inc;
        cyc_start <= cyc_next_whole;
        cyc_next <= {next_part_hi, next_part_lo[31:0]};
        cyc_next_carry <= next_part_lo[32];
        cyc_pulse <= 1'b1;
      end else if (!cyc_pulse && !cyc_pulse_d) begin
        cyc_next <= cyc_sum;
        cyc_next_carry <= 1'b0;
      end
    end
  end

  assign tb_cycle_num   = cyc_num;
  assign tb_cycle_start = {cyc_start, {FRAC_W{1'b0}}};
  assign tb_cycle_pulse = cyc_pulse;

  // Position inside the cycle, clamped at zero after a backward step. The
  // low half of clu_s7 - cyc_start was taken a cycle early against both the
  // start and the next boundary, and the crossing of that cycle picks one.
  // The upper half is finished here, against the start now in force.
  wire [32:0] ofs_lo_pick = cyc_pulse ? ofs_next_lo : ofs_start_lo;
  wire [31:0] ofs_lo = ofs_lo_pick[31:0];
  wire [NS_W-33:0] ofs_hi = ofs_clu_hi - cyc_start[NS_W-1:32] -
      {{(NS_W - 33) {1'b0}}, ofs_lo_pick[32]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_num   <= {ICYCLE_W{1'b0}};
      pos_ofs   <= 32'd0;
      pos_start <= {LAUNCH_W{1'b0}};
      pos_now   <= {LAUNCH_W{1'b0}};
    end else begin
      pos_num   <= cyc_num;
      pos_start <= cyc_start[LAUNCH_W-1:0];
      pos_now   <= clu_s7;
      if (ofs_hi[NS_W-33]) begin
        pos_ofs <= 32'd0;
      end else if (|ofs_hi[NS_W-34:0]) begin
        pos_ofs <= 32'hffff_ffff;
      end else begin
        pos_ofs <= ofs_lo;
      end
    end
  end

  // Step requests. A request of either source enters a two-stage adder
  // that adds it to the steps waiting for the same correction point and
  // checks the sum against the limit before anything is written. Requests
  // less than two cycles apart are refused on entry, so the two stages
  // never hold two requests and every add sees the result of the one
  // before. When both sources ask in one cycle the synchronization unit's
  // step is taken and the register's is refused.
  //
  // Waiting steps: pend_step for the next cycle start, cur_step for the
  // correction point of the current cycle. The arm, one cycle after
  // tb_cycle_pulse, moves the pending step to the current one, unless a
  // current step is still waiting (only after a shorter cycle length), which
  // then stays for the new cycle's correction point.
  reg [TIME_W-1:0] pend_step;
  reg pend_valid;
  reg [TIME_W-1:0] cur_step;
  reg cur_valid;
  reg quarter_open;
  // The sum is written at once and the limit is judged beside it. A
  // refused sum is undone in the next cycle from a copy of what it
  // replaced, and the reads of that cycle (the next request's base and the
  // arm) take the copy. This keeps the limit out of the wide write enables.
  reg add_refused;
  reg undo_to_cur;
  reg undo_valid;
  reg [TIME_W-1:0] undo_step;
  wire [TIME_W-1:0] pend_step_now = (add_refused && !undo_to_cur) ? undo_step : pend_step;
  wire pend_valid_now = (add_refused && !undo_to_cur) ? undo_valid : pend_valid;
  wire [TIME_W-1:0] cur_step_now = (add_refused && undo_to_cur) ? undo_step : cur_step;
  wire cur_valid_now = (add_refused && undo_to_cur) ? undo_valid : cur_valid;
  wire arm_go = cyc_pulse_d;
  wire arm_moves = arm_go && !cur_valid_now;
  wire quarter_hit = {pos_ofs, 2'b00} >= {2'b00, cfg_icycle_len};
  wire quarter_open_next = arm_go ? !quarter_hit : (quarter_hit || cyc_pulse) ? 1'b0 : quarter_open;

  // The base of the add is chosen as the request is taken. A request taken
  // in the cycle of tb_cycle_pulse reaches the adder in the arm cycle: a
  // synchronization step then adds to the step being armed, and a register
  // step starts the next one from zero.
  reg req_seen;
  reg rq_valid;
  reg rq_sync;
  reg rq_to_cur;
  reg rq_base_cur;
  reg rq_base_pend;
  reg [TIME_W-1:0] rq_step;
  reg [1:0] spacing_refused;
  wire req_any = cfg_tb_corr_valid || sync_corr_valid;
  wire take_sync = sync_corr_valid && !req_seen;
  wire take_register = cfg_tb_corr_valid && !sync_corr_valid && !req_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_seen        <= 1'b0;
      rq_valid        <= 1'b0;
      rq_sync         <= 1'b0;
      rq_to_cur       <= 1'b0;
      rq_base_cur     <= 1'b0;
      rq_base_pend    <= 1'b0;
      rq_step         <= {TIME_W{1'b0}};
      spacing_refused <= 2'b00;
    end else begin
      req_seen <= req_any;
      rq_valid <= take_sync || take_register;
      rq_sync <= take_sync;
      rq_to_cur <= take_sync && (cyc_pulse || quarter_open_next);
      rq_base_cur <= take_sync && (cyc_pulse ? cur_valid_now : quarter_open_next);
      rq_base_pend    <= take_sync ? (cyc_pulse ? !cur_valid_now : !quarter_open_next) :
          !(cyc_pulse && !cur_valid_now);
      spacing_refused <= {
        sync_corr_valid && req_seen, cfg_tb_corr_valid && (sync_corr_valid || req_seen)
      };
      if (take_sync) begin
        rq_step <= sync_corr_offset;
      end else if (take_register) begin
        rq_step <= cfg_tb_corr_offset;
      end
    end
  end

  // Add stage 1: the lower parts. Besides the sum S = base + step, the
  // limit needs the signs of S - Q and S + Q - 1, with Q = L * 2^14 the
  // quarter cycle in 48.16. Those two are taken through a carry-save layer,
  // so all three sums split at bit 26 with one carry each, and the upper
  // parts are added in stage 2 from registers.
  localparam XW = TIME_W + 2;
  localparam SPLIT = 26;
  localparam HW = XW - SPLIT;
  reg add_valid;
  reg add_sync;
  reg add_to_cur;
  reg [SPLIT-1:0] add_sum_lo;
  reg add_sum_carry;
  reg add_over_carry;
  reg add_under_carry;
  reg add_over_shift;
  reg add_under_shift;
  reg [TIME_W-SPLIT-1:0] add_base_hi;
  reg [TIME_W-SPLIT-1:0] add_step_hi;
  reg [HW-1:0] add_over_xor;
  reg [HW-2:0] add_over_maj;
  reg [HW-1:0] add_under_xor;
  reg [HW-2:0] add_under_maj;
  reg [XW-1:0] quarter_neg;
  reg [XW-1:0] quarter_less_one;
  wire [  TIME_W-1:0] rq_base = (pend_step_now & {TIME_W{rq_base_pend}}) |
      (cur_step_now & {TIME_W{rq_base_cur}});

  // The lower parts, below bit SPLIT: the sum with its carry, and the
  // carries and shifted-out bits of the two carry-save sums. The split sits
  // well below bit 32 to leave room for the base choice ahead of the adder.
  function [SPLIT+4:0] lower_part;
    input [SPLIT-1:0] base;
    input [SPLIT-1:0] step;
    input [SPLIT-1:0] over_const;
    input [SPLIT-1:0] under_const;
    reg [SPLIT:0] sum;
    reg [SPLIT-1:0] over_xor, over_maj, under_xor, under_maj;
    begin
      sum = {1'b0, base} + {1'b0, step};
      over_xor = base ^ step ^ over_const;
      over_maj = (base & step) | (base & over_const) | (step & over_const);
      under_xor = base ^ step ^ under_const;
      under_maj = (base & step) | (base & under_const) | (step & under_const);
      lower_part = {
        sum,
        over_xor > ~{over_maj[SPLIT-2:0], 1'b0},
        under_xor > ~{under_maj[SPLIT-2:0], 1'b0},
        over_maj[SPLIT-1],
        under_maj[SPLIT-1]
      };
    end
  endfunction

  // the carry-save layer of the upper parts is taken here as well
  wire [HW-1:0] rq_base_hi_x = {{2{rq_base[TIME_W-1]}}, rq_base[TIME_W-1:SPLIT]};
  wire [HW-1:0] rq_step_hi_x = {{2{rq_step[TIME_W-1]}}, rq_step[TIME_W-1:SPLIT]};
  wire [HW-1:0] rq_over_xor = rq_base_hi_x ^ rq_step_hi_x ^ quarter_neg[XW-1:SPLIT];
  wire [HW-2:0] rq_over_maj = (rq_base_hi_x[HW-2:0] & rq_step_hi_x[HW-2:0]) |
      (rq_base_hi_x[HW-2:0] & quarter_neg[XW-2:SPLIT]) |
      (rq_step_hi_x[HW-2:0] & quarter_neg[XW-2:SPLIT]);
  wire [HW-1:0] rq_under_xor = rq_base_hi_x ^ rq_step_hi_x ^ quarter_less_one[XW-1:SPLIT];
  wire [HW-2:0] rq_under_maj = (rq_base_hi_x[HW-2:0] & rq_step_hi_x[HW-2:0]) |
      (rq_base_hi_x[HW-2:0] & quarter_less_one[XW-2:SPLIT]) |
      (rq_step_hi_x[HW-2:0] & quarter_less_one[XW-2:SPLIT]);

  wire [SPLIT+4:0] lower_pick = lower_part(
      rq_base[SPLIT-1:0], rq_step[SPLIT-1:0], quarter_neg[SPLIT-1:0], quarter_less_one[SPLIT-1:0]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid        <= 1'b0;
      add_sync         <= 1'b0;
      add_to_cur       <= 1'b0;
      add_sum_lo       <= {SPLIT{1'b0}};
      add_sum_carry    <= 1'b0;
      add_over_carry   <= 1'b0;
      add_under_carry  <= 1'b0;
      add_over_shift   <= 1'b0;
      add_under_shift  <= 1'b0;
      add_base_hi      <= {(TIME_W - SPLIT) {1'b0}};
      add_over_xor     <= {HW{1'b0}};
      add_over_maj     <= {(HW - 1) {1'b0}};
      add_under_xor    <= {HW{1'b0}};
      add_under_maj    <= {(HW - 1) {1'b0}};
      add_step_hi      <= {(TIME_W - SPLIT) {1'b0}};
      quarter_neg      <= {XW{1'b0}};
      quarter_less_one <= {XW{1'b0}};
    end else begin
      add_valid <= rq_valid;
      add_sync <= rq_sync;
      add_to_cur <= rq_to_cur;
      {add_sum_carry, add_sum_lo, add_over_carry, add_under_carry, add_over_shift,
       add_under_shift} <= lower_pick;
      add_base_hi <= rq_base[TIME_W-1:SPLIT];
      add_step_hi <= rq_step[TIME_W-1:SPLIT];
      add_over_xor <= rq_over_xor;
      add_over_maj <= rq_over_maj;
      add_under_xor <= rq_under_xor;
      add_under_maj <= rq_under_maj;
      quarter_neg <= {~{{(XW - 46) {1'b0}}, cfg_icycle_len} + 1'b1, 14'd0};
      quarter_less_one <= {{(XW - 46) {1'b0}}, cfg_icycle_len - 32'd1, 14'h3fff};
    end
  end

  // Add stage 2: the upper parts and the limit. The step is refused while
  // TT is enabled when S - Q is not negative or S + Q - 1 is negative.
  wire [HW-1:0] over_hi = add_over_xor + {add_over_maj, add_over_shift} +
      {{(HW - 1) {1'b0}}, add_over_carry};
  wire [HW-1:0] under_hi = add_under_xor + {add_under_maj, add_under_shift} +
      {{(HW - 1) {1'b0}}, add_under_carry};
  wire [TIME_W-SPLIT-1:0] add_sum_hi = add_base_hi + add_step_hi +
      {{(TIME_W - SPLIT - 1) {1'b0}}, add_sum_carry};
  wire [TIME_W-1:0] add_sum = {add_sum_hi, add_sum_lo};
  wire add_over = !over_hi[HW-1] || under_hi[HW-1];
  wire commit_cur = add_valid && add_to_cur;
  wire commit_pend = add_valid && !add_to_cur;


  // Refusals, one reported per cycle, the synchronization unit's first
  reg [1:0] refused_wait;
  reg refused_sync;
  wire [         1:0] refused_all = refused_wait | spacing_refused | {load_refused, 1'b0} |
      {add_refused && refused_sync, add_refused && !refused_sync};
  wire [1:0] refused_sent = refused_all[1] ? 2'b10 : refused_all;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_wait           <= 2'b00;
      tb_corr_refused_valid  <= 1'b0;
      tb_corr_refused_source <= 1'b0;
    end else begin
      refused_wait           <= refused_all & ~refused_sent;
      tb_corr_refused_valid  <= |refused_all;
      tb_corr_refused_source <= refused_all[1];
    end
  end

  // Arming at every cycle start, one cycle after tb_cycle_pulse: the
  // correction point of the new cycle is computed, and the quarter in
  // which the synchronization unit adds to the current step opens.
  reg eff_go;
  reg eff_run;
  reg eff_ready;
  reg [NS_W-1:0] eff_base;
  reg eff_base_carry;
  reg [31:0] eff_lo;
  reg eff_borrow;
  reg next_busy;
  wire [32:0] eff_lo_diff = {1'b0, eff_base[15:0], 16'd0} - {1'b0, off_reg[31:0]};

  // off_next follows every change of cur_step two cycles later, its lower
  // half first
  reg next_upper;
  reg next_carry;
  wire [32:0] offset_next_lo = {1'b0, off_reg[31:0]} + {1'b0, cur_step[31:0]};
  wire [31:0] offset_next_hi = off_reg[63:32] + cur_step[63:32] + {31'd0, next_carry};
  // cur_step is written by a sum, an undo, the arm or an apply
  wire cur_written = commit_cur || (add_refused && undo_to_cur) || arm_moves || apply_now;
  assign armed = cur_valid && eff_ready && !next_busy && !(add_valid && add_to_cur) &&
      !(add_refused && undo_to_cur);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_step      <= {TIME_W{1'b0}};
      pend_valid     <= 1'b0;
      cur_step       <= {TIME_W{1'b0}};
      cur_valid      <= 1'b0;
      quarter_open   <= 1'b0;
      eff_go         <= 1'b0;
      eff_run        <= 1'b0;
      eff_ready      <= 1'b0;
      eff_base       <= {NS_W{1'b0}};
      eff_base_carry <= 1'b0;
      eff_lo         <= 32'd0;
      eff_borrow     <= 1'b0;
      eff_reg        <= {TIME_W{1'b0}};
      next_busy      <= 1'b0;
      next_upper     <= 1'b0;
      next_carry     <= 1'b0;
      add_refused    <= 1'b0;
      refused_sync   <= 1'b0;
      undo_to_cur    <= 1'b0;
      undo_valid     <= 1'b0;
      undo_step      <= {TIME_W{1'b0}};
      off_next       <= {TIME_W{1'b0}};
      off_reg        <= {TIME_W{1'b0}};
    end else begin
      // undo of a refused sum
      if (add_refused && undo_to_cur) begin
        cur_step  <= undo_step;
        cur_valid <= undo_valid;
        next_busy <= 1'b1;
      end else if (add_refused) begin
        pend_step  <= undo_step;
        pend_valid <= undo_valid;
      end

      // the sum, and the copy of what it replaces; a sum for the pending
      // step written in the arm cycle lands in the current one
      add_refused  <= add_valid && cfg_sc_tt_en && add_over;
      refused_sync <= add_sync;
      undo_to_cur  <= add_to_cur || arm_moves;
      undo_valid   <= add_to_cur ? cur_valid_now : pend_valid_now;
      undo_step    <= add_to_cur ? cur_step_now : pend_step_now;
      if (commit_pend) begin
        pend_step  <= add_sum;
        pend_valid <= 1'b1;
      end
      if (commit_cur) begin
        cur_step  <= add_sum;
        cur_valid <= 1'b1;
        next_busy <= 1'b1;
      end

      // the quarter closes on cluster time and at the next cycle start
      quarter_open <= quarter_open_next;

      eff_go <= 1'b0;
      if (arm_moves && !commit_cur) begin
        cur_step   <= commit_pend ? add_sum : pend_step_now;
        cur_valid  <= commit_pend || pend_valid_now;
        next_busy  <= 1'b1;
        pend_step  <= {TIME_W{1'b0}};
        pend_valid <= 1'b0;
      end
      if (arm_go) begin
        eff_go <= 1'b1;
        eff_ready <= 1'b0;
        {eff_base_carry, eff_base[31:0]} <= {1'b0, cyc_start[31:0]} + {2'b00, cfg_icycle_len[31:1]};
        eff_base[NS_W-1:32] <= cyc_start[NS_W-1:32];
      end

      // correction point in local time, eff = start + L/2 - offset, in halves
      eff_run <= eff_go;
      if (eff_go) begin
        eff_lo              <= eff_lo_diff[31:0];
        eff_borrow          <= eff_lo_diff[32];
        eff_base[NS_W-1:32] <= eff_base[NS_W-1:32] + {{(NS_W - 33) {1'b0}}, eff_base_carry};
      end
      if (eff_run) begin
        eff_reg   <= {eff_base[47:16] - off_reg[63:32] - {31'd0, eff_borrow}, eff_lo};
        eff_ready <= 1'b1;
      end

      // a write of cur_step in either half restarts the two halves, and
      // next_busy stays set until both have followed it
      next_upper <= next_busy && !next_upper && !cur_written;
      if (next_busy && !next_upper) begin
        off_next[31:0] <= offset_next_lo[31:0];
        next_carry     <= offset_next_lo[32];
      end
      if (next_upper) begin
        off_next[63:32] <= offset_next_hi;
        if (!cur_written) begin
          next_busy <= 1'b0;
        end
      end

      // apply at the first sample at or past eff
      if (apply_now) begin
        off_reg   <= off_next;
        cur_step  <= {TIME_W{1'b0}};
        cur_valid <= 1'b0;
      end

      // a load replaces the offset and drops every waiting step
      if (load_go) begin
        off_reg    <= load_offset;
        off_next   <= load_offset;
        cur_step   <= {TIME_W{1'b0}};
        cur_valid  <= 1'b0;
        pend_step  <= {TIME_W{1'b0}};
        pend_valid <= 1'b0;
        next_busy  <= 1'b0;
      end
    end
  end

  // Samples for the port time copies
  reg [4:0] smp_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_count          <= 5'd0;
      tb_smp_toggle      <= 1'b0;
      tb_smp_local       <= {TIME_W{1'b0}};
      tb_smp_offset      <= {TIME_W{1'b0}};
      tb_smp_offset_next <= {TIME_W{1'b0}};
      tb_smp_offset_eff  <= {TIME_W{1'b0}};
      tb_smp_rate        <= {RATE_W{1'b0}};
    end else begin
      smp_count <= smp_count + 1'b1;
      if ({1'b0, smp_count} == SMP_PERIOD - 6'd1) begin
        tb_smp_toggle <= ~tb_smp_toggle;
        tb_smp_local  <= loc_s6;
        tb_smp_offset <= off_s6;
        // while a waiting step is still being settled (its sum, its undo or
        // off_next), the previous announcement stands
        if (!cur_valid || armed) begin
          tb_smp_offset_next <= armed ? off_next : off_reg;
        end
        tb_smp_offset_eff <= eff_reg;
        tb_smp_rate       <= cfg_tb_rate;
      end
    end
  end

endmodule
