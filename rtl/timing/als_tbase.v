// Time base. Local time runs freely at the configured rate and is never
// stepped; cluster time is local time plus an offset that changes at most
// once per integration cycle, at the middle of the cycle. The step is
// armed at the cycle start and published to the port time copies with
// the local time at which it takes effect, so the ports switch offsets on
// their own at exactly the same local time as the core. The integration
// cycle follows cluster time one boundary at a time; after a length change
// or an applied step, the cycle number and start are derived again from a
// snapshot of cluster time by a bit-serial divider.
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
    tb_grid_offset,
    tb_grid_length,
    tb_cluster_ns,
    tb_cycle_num,
    tb_cycle_pulse,
    tb_cycle_jump,
    tb_sample_toggle,
    tb_sample_local,
    tb_sample_offset,
    tb_sample_offset_next,
    tb_sample_offset_eff,
    tb_sample_rate,
    position_number,
    position_offset,
    position_start,
    position_now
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
  output reg [TIME_W-1:0] tb_grid_offset;
  output reg [31:0] tb_grid_length;
  output wire [FULL_NS_W-1:0] tb_cluster_ns;
  output wire [ICYCLE_W-1:0] tb_cycle_num;
  output wire tb_cycle_pulse;
  output reg tb_cycle_jump;
  output reg tb_sample_toggle;
  output reg [TIME_W-1:0] tb_sample_local;
  output reg [TIME_W-1:0] tb_sample_offset;
  output reg [TIME_W-1:0] tb_sample_offset_next;
  output reg [TIME_W-1:0] tb_sample_offset_eff;
  output reg [RATE_W-1:0] tb_sample_rate;
  // position for the schedule engine and egress
  output reg [ICYCLE_W-1:0] position_number;
  output reg [31:0] position_offset;
  output reg [LAUNCH_W-1:0] position_start;
  output reg [LAUNCH_W-1:0] position_now;

  localparam ACC_LO_W = TB_RATE_INT_W + TB_ACC_FRAC_W;
  localparam ACC_HI_W = FULL_NS_W - TB_RATE_INT_W;
  localparam ACC_DROP_W = TB_ACC_FRAC_W - FRAC_W;
  localparam [5:0] SMP_PERIOD = TB_SAMPLE_PERIOD;

  // Accumulator, low part with the rate, high part with a registered carry
  reg [           ACC_LO_W-1:0] accumulator_low;
  reg                           accumulator_carry;
  reg [           ACC_HI_W-1:0] accumulator_high;
  reg [ACC_LO_W-ACC_DROP_W-1:0] accumulator_low_delayed;
  // The 40-bit sum is taken in two halves, the upper one for both carries
  localparam ACC_SPLIT = ACC_LO_W / 2;
  wire [             ACC_SPLIT:0] accumulator_part_low =
      {1'b0, accumulator_low[ACC_SPLIT-1:0]} + {1'b0, cfg_tb_rate[ACC_SPLIT-1:0]};
  wire [  ACC_LO_W-ACC_SPLIT:0] accumulator_part_high0 =
      {1'b0, accumulator_low[ACC_LO_W-1:ACC_SPLIT]} + {1'b0, cfg_tb_rate[ACC_LO_W-1:ACC_SPLIT]};
  wire [ACC_LO_W-ACC_SPLIT:0] accumulator_part_high1 = accumulator_part_high0 + 1'b1;
  wire [ACC_LO_W:0] accumulator_low_sum = {
    accumulator_part_low[ACC_SPLIT] ? accumulator_part_high1 : accumulator_part_high0,
    accumulator_part_low[ACC_SPLIT-1:0]
  };

  // the upper 56 bits take the carry, their upper half only when the lower
  // half is all ones
  localparam HI_SPLIT = ACC_HI_W / 2;
  wire [HI_SPLIT-1:0] accumulator_high_low_plus = accumulator_high[HI_SPLIT-1:0] + 1'b1;
  wire [ACC_HI_W-HI_SPLIT-1:0] accumulator_high_top_plus = accumulator_high[ACC_HI_W-1:HI_SPLIT] + 1'b1;
  wire accumulator_high_low_full = &accumulator_high[HI_SPLIT-1:0];
  wire [         ACC_HI_W-1:0] accumulator_high_next = !accumulator_carry ? accumulator_high :
      {accumulator_high_low_full ? accumulator_high_top_plus : accumulator_high[ACC_HI_W-1:HI_SPLIT], accumulator_high_low_plus};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_low    <= {ACC_LO_W{1'b0}};
      accumulator_carry <= 1'b0;
      accumulator_high    <= {ACC_HI_W{1'b0}};
      accumulator_low_delayed  <= {(ACC_LO_W - ACC_DROP_W) {1'b0}};
    end else begin
      accumulator_low    <= accumulator_low_sum[ACC_LO_W-1:0];
      accumulator_carry <= accumulator_low_sum[ACC_LO_W];
      accumulator_high    <= accumulator_high_next;
      accumulator_low_delayed  <= accumulator_low[ACC_LO_W-1:ACC_DROP_W];
    end
  end

  // {accumulator_high, accumulator_low_delayed} is the accumulator value of the previous cycle, with
  // the fraction cut to 16 bits
  wire [FULL_NS_W+FRAC_W-1:0] local_full = {accumulator_high, accumulator_low_delayed};
  wire [          TIME_W-1:0] local_short = local_full[TIME_W-1:0];
  wire [                15:0] local_top = local_full[FULL_NS_W+FRAC_W-1-:16];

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

  // Grid derivation state, driven further down
  reg [TB_DERIVE_STATE_W-1:0] derive_state;
  reg derive_freeze;
  reg derive_grid_moves;
  reg derive_changed;
  reg [NS_W-1:0] derive_time;
  reg [31:0] derive_remainder;
  reg [ICYCLE_W-1:0] derive_quotient;
  reg [TIME_W-1:0] derive_offset;

  // The start is the snapshot minus the remainder, subtracted in two
  // cycles because one 48-bit subtract behind the load select missed the
  // clock in whole-top synthesis
  reg [TB_DERIVE_SPLIT_W:0] derive_start_low;
  wire [NS_W-TB_DERIVE_SPLIT_W-1:0] derive_start_high =
      derive_time[NS_W-1:TB_DERIVE_SPLIT_W] -
      {{(NS_W - 32) {1'b0}}, derive_remainder[31:TB_DERIVE_SPLIT_W]} -
      {{(NS_W - TB_DERIVE_SPLIT_W - 1) {1'b0}}, derive_start_low[TB_DERIVE_SPLIT_W]};
  wire derive_trigger;
  wire derive_load_next = derive_state == TB_DERIVE_CHECK && !derive_trigger && !load_go;

  // Both kinds of load write the cycle registers from one flip-flop select,
  // because the select sits ahead of the start-plus-length adder
  reg cycle_load;
  reg derive_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_go      <= 1'b0;
      cycle_load   <= 1'b0;
      derive_go    <= 1'b0;
      load_refused <= 1'b0;
      load_offset  <= {TIME_W{1'b0}};
      load_cycle   <= {ICYCLE_W{1'b0}};
      load_start   <= {NS_W{1'b0}};
      load_hold    <= 4'd0;
    end else begin
      load_go      <= sync_load_valid && !cfg_sc_tt_en;
      cycle_load   <= (sync_load_valid && !cfg_sc_tt_en) || derive_load_next;
      derive_go    <= derive_load_next && !(sync_load_valid && !cfg_sc_tt_en);
      load_refused <= sync_load_valid && cfg_sc_tt_en;

      // the derived cycle goes through the same registers as a load
      if (derive_state == TB_DERIVE_JOIN) begin
        load_cycle <= derive_quotient;
        load_start <= {derive_start_high, derive_start_low[TB_DERIVE_SPLIT_W-1:0]};
      end
      if (sync_load_valid) begin
        load_offset <= sync_load_offset;
        load_cycle  <= sync_load_cycle;
        load_start  <= sync_load_start[TIME_W-1:FRAC_W];
      end
      if (load_go) begin
        load_hold <= LOAD_HOLD_CYCLES;
      end else if (derive_go) begin
        load_hold <= TB_DERIVE_HOLD_CYCLES;
      end else if (load_hold != 4'd0) begin
        load_hold <= load_hold - 4'd1;
      end
    end
  end

  // Offset state
  reg  [TIME_W-1:0] offset_reg;
  wire              armed;
  reg  [TIME_W-1:0] offset_next;
  reg  [TIME_W-1:0] effective_reg;

  // Stage 2: low half of local >= eff
  reg  [TIME_W-1:0] local_s2;
  reg  [      15:0] top_s2;
  reg               borrow_s2;
  wire              compare_low_borrow = local_short[31:0] < effective_reg[31:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_s2    <= {TIME_W{1'b0}};
      top_s2    <= 16'd0;
      borrow_s2 <= 1'b0;
    end else begin
      local_s2    <= local_short;
      top_s2    <= local_top;
      borrow_s2 <= compare_low_borrow;
    end
  end

  // Stage 3: upper half and the offset that applies to this sample
  wire [31:0] compare_high = local_s2[63:32] - effective_reg[63:32] - {31'd0, borrow_s2};
  // The compare takes two stages, so a freshly armed eff is trusted only
  // from the third cycle on.
  reg armed_s2;
  reg armed_s3;
  wire apply_now = armed && armed_s3 && compare_high < 32'h8000_0000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_s2 <= 1'b0;
      armed_s3 <= 1'b0;
    end else begin
      armed_s2 <= armed && !apply_now;
      armed_s3 <= armed_s2 && armed && !apply_now;
    end
  end
  wire [TIME_W-1:0] offset_sample = apply_now ? offset_next : offset_reg;

  reg [TIME_W-1:0] local_s3;
  reg [15:0] top_s3;
  reg [TIME_W-1:0] offset_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_s3 <= {TIME_W{1'b0}};
      top_s3 <= 16'd0;
      offset_s3 <= {TIME_W{1'b0}};
    end else begin
      local_s3 <= local_s2;
      top_s3 <= top_s2;
      offset_s3 <= offset_sample;
    end
  end

  // Stages 4 to 6: cluster = local + offset, split in three adds
  reg [TIME_W-1:0] local_s4, offset_s4;
  reg [15:0] top_s4;
  reg [31:0] cluster_low_s4;
  reg        carry_s4;
  reg [TIME_W-1:0] local_s5, offset_s5;
  reg [      15:0] top_s5;
  reg [TIME_W-1:0] cluster_s5;
  reg              carry_s5;
  reg [TIME_W-1:0] local_s6, offset_s6, cluster_s6;
  reg  [15:0] top_s6;
  wire [32:0] add_low = {1'b0, local_s3[31:0]} + {1'b0, offset_s3[31:0]};
  wire [32:0] add_middle = {1'b0, local_s4[63:32]} + {1'b0, offset_s4[63:32]} + {32'd0, carry_s4};
  wire [15:0] add_top = top_s5 + {16{offset_s5[TIME_W-1]}} + {15'd0, carry_s5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_s4 <= {TIME_W{1'b0}};
      offset_s4 <= {TIME_W{1'b0}};
      top_s4 <= 16'd0;
      cluster_low_s4 <= 32'd0;
      carry_s4 <= 1'b0;
      local_s5 <= {TIME_W{1'b0}};
      offset_s5 <= {TIME_W{1'b0}};
      top_s5 <= 16'd0;
      cluster_s5 <= {TIME_W{1'b0}};
      carry_s5 <= 1'b0;
      local_s6 <= {TIME_W{1'b0}};
      offset_s6 <= {TIME_W{1'b0}};
      cluster_s6 <= {TIME_W{1'b0}};
      top_s6 <= 16'd0;
    end else begin
      local_s4 <= local_s3;
      offset_s4 <= offset_s3;
      top_s4 <= top_s3;
      cluster_low_s4 <= add_low[31:0];
      carry_s4 <= add_low[32];
      local_s5 <= local_s4;
      offset_s5 <= offset_s4;
      top_s5 <= top_s4;
      cluster_s5 <= {add_middle[31:0], cluster_low_s4};
      carry_s5 <= add_middle[32];
      local_s6 <= local_s5;
      offset_s6 <= offset_s5;
      cluster_s6 <= cluster_s5;
      top_s6 <= add_top;
    end
  end

  assign tb_local      = local_s6;
  assign tb_offset     = offset_s6;
  assign tb_cluster    = cluster_s6;
  assign tb_cluster_ns = {top_s6, cluster_s6[TIME_W-1:FRAC_W]};

  // Integration cycle tracking
  reg [ICYCLE_W-1:0] cycle_number;
  reg [ICYCLE_W-1:0] cycle_number_plus;
  reg [NS_W-1:0] cycle_start;
  reg [NS_W-1:0] cycle_next;
  reg cycle_next_carry;
  reg cycle_pulse;
  reg [NS_W-1:0] cycle_sum;
  reg [LAUNCH_W-1:0] cluster_s7;
  reg [32:0] position_start_low;
  reg [32:0] position_next_low;
  reg [NS_W-33:0] position_cluster_high;
  wire [NS_W-1:0] cluster_ns_s6 = cluster_s6[TIME_W-1:FRAC_W];
  // The crossing compare is made a stage early, on the cluster time that
  // stage 6 is about to take, against the boundary in force and against the
  // one after it, which a crossing in the same cycle loads. A reload of a
  // changed boundary leaves the early compare stale, so no crossing is
  // taken in the cycle after it. Until the first boundary is loaded after
  // reset, no crossing is taken at all.
  wire [NS_W-1:0] cluster_ns_s5 = cluster_s5[TIME_W-1:FRAC_W];
  //
  // The boundary is kept with the carry of its last step into bit 32
  // still waiting (cycle_next_carry), so a crossing adds the length to the
  // lower 32 bits only. Both compares take that carry as a third term.
  wire [NS_W-1:0] carry_term = {{(NS_W - 33) {1'b0}}, cycle_next_carry, 32'd0};
  wire [NS_W-1:0] after_term = {{(NS_W - 33) {1'b0}}, cycle_next_carry, cfg_icycle_len};
  wire [NS_W-1:0] cross_now_diff = three_sub(cluster_ns_s5, cycle_next, carry_term);
  wire [NS_W-1:0] cross_after_diff = three_sub(cluster_ns_s5, cycle_next, after_term);

  // a - b - c through one carry-save layer
  function [NS_W-1:0] three_sub;
    input [NS_W-1:0] a;
    input [NS_W-1:0] b;
    input [NS_W-1:0] c;
    reg [NS_W-1:0] xor_part;
    reg [NS_W-2:0] majority_part;
    begin
      xor_part = a ^ ~b ^ ~c;
      majority_part = (a[NS_W-2:0] & ~b[NS_W-2:0]) | (a[NS_W-2:0] & ~c[NS_W-2:0]) |
          (~b[NS_W-2:0] & ~c[NS_W-2:0]);
      three_sub = xor_part + {majority_part, 1'b1} + {{(NS_W - 1) {1'b0}}, 1'b1};
    end
  endfunction
  reg cross_now_q;
  reg boundary_set;
  reg cross_after_q;
  reg reload_moved;
  wire cycle_cross = cycle_pulse ? cross_after_q : cross_now_q;
  wire cycle_take = cycle_cross && !reload_moved && boundary_set && !load_go && load_hold == 4'd0 &&
      !derive_freeze;
  // The boundary after a loaded start is kept as a net of its own, because
  // synthesis otherwise shares one adder between this sum and the
  // crossing's, with the load select ahead of its carry chain
  (* keep *)
  wire [32:0] load_next_low = {1'b0, load_start[31:0]} + {1'b0, cfg_icycle_len};
  wire [32:0] start_low = {1'b0, cluster_ns_s6[31:0]} - {1'b0, cycle_start[31:0]};
  wire [32:0] next_low = {1'b0, cluster_ns_s6[31:0]} - {1'b0, cycle_next[31:0]};

  // Next boundary after a crossing, and the boundary in force with its
  // waiting carry taken in. The lower word is added in two halves, the
  // upper one for both carries, so that the write after the crossing
  // choice does not wait on a 32-bit carry chain (short of the margin in
  // the whole top).
  wire [16:0] next_half_low = {1'b0, cycle_next[15:0]} + {1'b0, cfg_icycle_len[15:0]};
  wire [16:0] next_half_high = {1'b0, cycle_next[31:16]} + {1'b0, cfg_icycle_len[31:16]};
  wire [17:0] next_half_high_plus = {1'b0, cycle_next[31:16], 1'b1} + {1'b0, cfg_icycle_len[31:16], 1'b1};
  wire [32:0] next_part_low = {
    next_half_low[16] ? next_half_high_plus[17:1] : next_half_high, next_half_low[15:0]
  };
  // the low bit only carries in
  wire unused_next_carry_in = next_half_high_plus[0];
  wire [NS_W-33:0] next_part_high = cycle_next[NS_W-1:32] + {{(NS_W - 33) {1'b0}}, cycle_next_carry};
  wire [NS_W-1:0] cycle_next_whole = {next_part_high, cycle_next[31:0]};

  // start plus length, for a changed length, in two stages
  reg [31:0] sum_part_low;
  reg sum_part_carry;
  reg [NS_W-33:0] sum_part_high;
  reg cycle_pulse_delayed;

  // Outside a crossing the next boundary is reloaded from a registered sum,
  // so the crossing decision selects sums rather than adder inputs. That sum
  // takes two stages and is stale in the two cycles after a crossing, where
  // the boundary holds.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_number          <= {ICYCLE_W{1'b0}};
      cycle_number_plus     <= {{(ICYCLE_W - 1) {1'b0}}, 1'b1};
      cross_now_q           <= 1'b0;
      cycle_next_carry      <= 1'b0;
      boundary_set          <= 1'b0;
      cross_after_q         <= 1'b0;
      reload_moved          <= 1'b0;
      cycle_start           <= {NS_W{1'b0}};
      cycle_next            <= {NS_W{1'b0}};
      cycle_pulse           <= 1'b0;
      cycle_sum             <= {NS_W{1'b0}};
      sum_part_low          <= 32'd0;
      sum_part_carry        <= 1'b0;
      sum_part_high         <= {(NS_W - 32) {1'b0}};
      cycle_pulse_delayed   <= 1'b0;
      cluster_s7            <= {LAUNCH_W{1'b0}};
      position_start_low    <= 33'd0;
      position_next_low     <= 33'd0;
      position_cluster_high <= {(NS_W - 32) {1'b0}};
    end else begin
      cluster_s7 <= cluster_ns_s6[LAUNCH_W-1:0];
      position_start_low <= start_low;
      position_next_low <= next_low;
      position_cluster_high <= cluster_ns_s6[NS_W-1:32];
      cycle_pulse <= 1'b0;
      cycle_pulse_delayed <= cycle_pulse;
      {sum_part_carry, sum_part_low} <= {1'b0, cycle_start[31:0]} + {1'b0, cfg_icycle_len};
      sum_part_high <= cycle_start[NS_W-1:32];
      cycle_sum <= {sum_part_high + {{(NS_W - 33) {1'b0}}, sum_part_carry}, sum_part_low};
      cycle_number_plus <= cycle_take ? cycle_number_plus + 1'b1 : cycle_number_plus;
      cross_now_q <= !cross_now_diff[NS_W-1];
      boundary_set <= cycle_next_whole != cycle_start;
      cross_after_q <= !cross_after_diff[NS_W-1];
      reload_moved <= !cycle_take && !cycle_pulse && !cycle_pulse_delayed && cycle_sum != cycle_next_whole;
      if (cycle_load) begin
        cycle_number <= load_cycle;
        cycle_number_plus <= load_cycle + 1'b1;
        cycle_start <= load_start;
        cycle_next <= {load_start[NS_W-1:32], load_next_low[31:0]};
        cycle_next_carry <= load_next_low[32];
        cycle_pulse <= load_go || derive_changed;
      end else if (cycle_take) begin
        cycle_number <= cycle_number_plus;
        cycle_start <= cycle_next_whole;
        cycle_next <= {next_part_high, next_part_low[31:0]};
        cycle_next_carry <= next_part_low[32];
        cycle_pulse <= 1'b1;
      end else if (!cycle_pulse && !cycle_pulse_delayed) begin
        cycle_next <= cycle_sum;
        cycle_next_carry <= 1'b0;
      end
    end
  end

  // Grid derivation. A new length or an applied step stops the crossings
  // and, once the step has reached tb_cluster, takes a snapshot of cluster
  // time. Division gives one quotient bit per cycle, the start is the
  // snapshot less the remainder, and the result is loaded like a time
  // line load, with a pulse only when it moves the cycle. A time line load
  // cancels the derivation, because it brings its own number and start.
  reg [TB_DERIVE_COUNT_W-1:0] derive_count;
  reg [31:0] derive_length;
  reg [TB_DERIVE_QUOTIENT_W-1:0] derive_dividend;
  wire derive_length_ok = |cfg_icycle_len[31:12];
  // An applied step starts the derivation a cycle later, from a register,
  // because the step compare ahead of the state logic missed the clock
  reg derive_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_step <= 1'b0;
    end else begin
      derive_step <= apply_now;
    end
  end

  assign derive_trigger = derive_length_ok && (derive_step || cfg_icycle_len != derive_length);

  // Non-restoring division: a negative partial remainder is not restored
  // but gets the length added in the next step. Both the sum and the
  // difference are formed every step and the sign only picks one, because
  // the sign's fan-out ahead of a single adder missed the clock.
  reg [TB_DERIVE_PARTIAL_W-1:0] derive_partial;
  wire derive_negative = derive_partial[TB_DERIVE_PARTIAL_W-1];
  wire [TB_DERIVE_PARTIAL_W-1:0] derive_shifted = {
    derive_partial[TB_DERIVE_PARTIAL_W-2:0], derive_dividend[TB_DERIVE_QUOTIENT_W-1]
  };
  wire [TB_DERIVE_PARTIAL_W-1:0] derive_length_wide = {
    {(TB_DERIVE_PARTIAL_W - 32) {1'b0}}, derive_length
  };
  // Each of them is added as a low half and an upper half formed for both
  // carries, so that no carry runs the full width of the step. The halves
  // are kept as nets of their own, because whole-top synthesis otherwise
  // joins them into one sum with the sign ahead of a carry chain of the
  // full width.
  localparam DERIVE_LOW_W = TB_DERIVE_PARTIAL_W / 2;
  localparam DERIVE_HIGH_W = TB_DERIVE_PARTIAL_W - DERIVE_LOW_W;
  wire [TB_DERIVE_PARTIAL_W-1:0] derive_length_inverse = ~derive_length_wide;
  (* keep *)
  wire [DERIVE_LOW_W:0] derive_plus_low = {1'b0, derive_shifted[DERIVE_LOW_W-1:0]} +
      {1'b0, derive_length_wide[DERIVE_LOW_W-1:0]};
  (* keep *)
  wire [DERIVE_HIGH_W-1:0] derive_plus_high = derive_shifted[TB_DERIVE_PARTIAL_W-1:DERIVE_LOW_W] +
      derive_length_wide[TB_DERIVE_PARTIAL_W-1:DERIVE_LOW_W];
  (* keep *)
  wire [DERIVE_HIGH_W-1:0] derive_plus_high_carry =
      derive_shifted[TB_DERIVE_PARTIAL_W-1:DERIVE_LOW_W] +
      derive_length_wide[TB_DERIVE_PARTIAL_W-1:DERIVE_LOW_W] + 1'b1;
  (* keep *)
  wire [DERIVE_LOW_W:0] derive_minus_low = {1'b0, derive_shifted[DERIVE_LOW_W-1:0]} +
      {1'b0, derive_length_inverse[DERIVE_LOW_W-1:0]} + 1'b1;
  (* keep *)
  wire [DERIVE_HIGH_W-1:0] derive_minus_high = derive_shifted[TB_DERIVE_PARTIAL_W-1:DERIVE_LOW_W] +
      derive_length_inverse[TB_DERIVE_PARTIAL_W-1:DERIVE_LOW_W];
  (* keep *)
  wire [DERIVE_HIGH_W-1:0] derive_minus_high_carry =
      derive_shifted[TB_DERIVE_PARTIAL_W-1:DERIVE_LOW_W] +
      derive_length_inverse[TB_DERIVE_PARTIAL_W-1:DERIVE_LOW_W] + 1'b1;
  wire [TB_DERIVE_PARTIAL_W-1:0] derive_plus = {
    derive_plus_low[DERIVE_LOW_W] ? derive_plus_high_carry : derive_plus_high,
    derive_plus_low[DERIVE_LOW_W-1:0]
  };
  wire [TB_DERIVE_PARTIAL_W-1:0] derive_minus = {
    derive_minus_low[DERIVE_LOW_W] ? derive_minus_high_carry : derive_minus_high,
    derive_minus_low[DERIVE_LOW_W-1:0]
  };
  wire [TB_DERIVE_PARTIAL_W-1:0] derive_next = derive_negative ? derive_plus : derive_minus;
  wire [TB_DERIVE_PARTIAL_W-1:0] derive_fixed = derive_partial + derive_length_wide;
  // the fixed remainder is below the length, so its top bits are zero
  wire [TB_DERIVE_PARTIAL_W-33:0] unused_derive_fixed = derive_fixed[TB_DERIVE_PARTIAL_W-1:32];

  // Each quotient bit is the sign of the partial remainder a step later,
  // taken from the register, so the adder's sign drives no quotient logic
  reg derive_quotient_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_quotient_take <= 1'b0;
      derive_quotient <= {ICYCLE_W{1'b0}};
    end else begin
      derive_quotient_take <= derive_state == TB_DERIVE_DIVIDE;
      if (derive_quotient_take) begin
        derive_quotient <= {derive_quotient[ICYCLE_W-2:0], !derive_negative};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_state      <= TB_DERIVE_IDLE;
      derive_freeze     <= 1'b0;
      derive_grid_moves <= 1'b0;
      derive_changed    <= 1'b0;
      derive_count      <= {TB_DERIVE_COUNT_W{1'b0}};
      derive_length     <= 32'd0;
      derive_time       <= {NS_W{1'b0}};
      derive_offset     <= {TIME_W{1'b0}};
      derive_dividend   <= {TB_DERIVE_QUOTIENT_W{1'b0}};
      derive_remainder  <= 32'd0;
      derive_partial    <= {TB_DERIVE_PARTIAL_W{1'b0}};
      derive_start_low  <= {(TB_DERIVE_SPLIT_W + 1) {1'b0}};
    end else begin
      case (derive_state)
        TB_DERIVE_WAIT: begin
          derive_count <= derive_count - 1'b1;
          if (derive_count == {TB_DERIVE_COUNT_W{1'b0}}) begin
            derive_state <= TB_DERIVE_DIVIDE;
            derive_count <= TB_DERIVE_QUOTIENT_W[TB_DERIVE_COUNT_W-1:0] - 1'b1;
            derive_time <= cluster_ns_s6;
            derive_offset <= offset_s6;
            derive_dividend <= cluster_ns_s6[TB_DERIVE_QUOTIENT_W-1:0];
            derive_partial <= {
              {(TB_DERIVE_PARTIAL_W - NS_W + TB_DERIVE_QUOTIENT_W) {1'b0}},
              cluster_ns_s6[NS_W-1:TB_DERIVE_QUOTIENT_W]
            };
          end
        end
        TB_DERIVE_DIVIDE: begin
          derive_count <= derive_count - 1'b1;
          derive_dividend <= {derive_dividend[TB_DERIVE_QUOTIENT_W-2:0], 1'b0};
          derive_partial <= derive_next;
          if (derive_count == {TB_DERIVE_COUNT_W{1'b0}}) begin
            derive_state <= TB_DERIVE_FIX;
          end
        end
        TB_DERIVE_FIX: begin
          derive_state <= TB_DERIVE_START;
          derive_remainder <= derive_negative ? derive_fixed[31:0] : derive_partial[31:0];
        end
        TB_DERIVE_START: begin
          derive_state <= TB_DERIVE_JOIN;
          derive_start_low <= {1'b0, derive_time[TB_DERIVE_SPLIT_W-1:0]} -
              {1'b0, derive_remainder[TB_DERIVE_SPLIT_W-1:0]};
        end
        TB_DERIVE_JOIN: begin
          derive_state <= TB_DERIVE_CHECK;
        end
        TB_DERIVE_CHECK: begin
          derive_state   <= TB_DERIVE_LOAD;
          derive_changed <= load_cycle != cycle_number || load_start != cycle_start;
        end
        TB_DERIVE_LOAD: begin
          derive_state  <= TB_DERIVE_IDLE;
          derive_freeze <= 1'b0;
        end
        default: begin
          derive_state <= TB_DERIVE_IDLE;
        end
      endcase

      // A step while TT is enabled is below a quarter cycle and lands at the
      // correction point, so it cannot move the grid
      if (derive_trigger) begin
        derive_state <= TB_DERIVE_WAIT;
        derive_freeze <= 1'b1;
        derive_grid_moves <= (derive_freeze && derive_grid_moves) || !cfg_sc_tt_en ||
            cfg_icycle_len != derive_length;
        derive_count <= TB_DERIVE_WAIT_CYCLES[TB_DERIVE_COUNT_W-1:0] - 1'b1;
        derive_length <= cfg_icycle_len;
      end else if (load_go) begin
        derive_state  <= TB_DERIVE_IDLE;
        derive_freeze <= 1'b0;
      end
    end
  end

  // Cycle moved by a load or a derivation, with the new number
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_cycle_jump <= 1'b0;
    end else begin
      tb_cycle_jump <= cycle_load && (load_go || derive_changed);
    end
  end

  assign tb_cycle_num   = cycle_number;
  assign tb_cycle_start = {cycle_start, {FRAC_W{1'b0}}};
  assign tb_cycle_pulse = cycle_pulse;

  // Offset and length of the grid in force. They follow the offset at
  // stage 6 unless a load or a derivation that can move the grid is under
  // way, and then move with the cycle registers, so the old grid stays
  // whole in its own time line until the new one is loaded. Stage 5 is
  // followed so that the copy equals tb_offset in the same cycle.
  wire grid_follow = (!derive_freeze || !derive_grid_moves) && load_hold == 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_grid_offset <= {TIME_W{1'b0}};
      tb_grid_length <= 32'd0;
    end else if (cycle_load) begin
      tb_grid_offset <= load_go ? load_offset : derive_offset;
      tb_grid_length <= load_go ? cfg_icycle_len : derive_length;
    end else if (grid_follow) begin
      tb_grid_offset <= offset_s5;
    end
  end

  // Position inside the cycle, clamped at zero after a backward step. The
  // low half of cluster_s7 - cycle_start was taken a cycle early against both the
  // start and the next boundary, and the crossing of that cycle picks one.
  // The upper half is finished here, against the start now in force.
  wire [32:0] position_low_pick = cycle_pulse ? position_next_low : position_start_low;
  wire [31:0] position_low = position_low_pick[31:0];
  wire [NS_W-33:0] position_high = position_cluster_high - cycle_start[NS_W-1:32] -
      {{(NS_W - 33) {1'b0}}, position_low_pick[32]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_number <= {ICYCLE_W{1'b0}};
      position_offset <= 32'd0;
      position_start <= {LAUNCH_W{1'b0}};
      position_now <= {LAUNCH_W{1'b0}};
    end else begin
      position_number <= cycle_number;
      position_start <= cycle_start[LAUNCH_W-1:0];
      position_now <= cluster_s7;
      if (position_high[NS_W-33]) begin
        position_offset <= 32'd0;
      end else if (|position_high[NS_W-34:0]) begin
        position_offset <= 32'hffff_ffff;
      end else begin
        position_offset <= position_low;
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
  // Waiting steps: pending_step for the next cycle start, current_step for the
  // correction point of the current cycle. The arm, one cycle after
  // tb_cycle_pulse, moves the pending step to the current one, unless a
  // current step is still waiting (only after a shorter cycle length), which
  // then stays for the new cycle's correction point.
  reg [TIME_W-1:0] pending_step;
  reg pending_valid;
  reg [TIME_W-1:0] current_step;
  reg current_valid;
  reg quarter_open;
  // The sum is written at once and the limit is judged beside it. A
  // refused sum is undone in the next cycle from a copy of what it
  // replaced, and the reads of that cycle (the next request's base and the
  // arm) take the copy. This keeps the limit out of the wide write enables.
  reg add_refused;
  reg undo_to_current;
  reg undo_valid;
  reg [TIME_W-1:0] undo_step;

  // The two undo selects are registered in four copies each, every copy
  // for a quarter of the step, because one select net ahead of the adder's
  // base missed the clock in the whole top
  localparam UNDO_COPIES = 4;
  localparam UNDO_PART_W = TIME_W / UNDO_COPIES;
  (* keep *) reg [UNDO_COPIES-1:0] undo_pending_select;
  (* keep *) reg [UNDO_COPIES-1:0] undo_current_select;
  wire [TIME_W-1:0] pending_step_now;
  wire [TIME_W-1:0] current_step_now;
  genvar part;
  generate
    for (part = 0; part < UNDO_COPIES; part = part + 1) begin : g_undo_select
      assign pending_step_now[part*UNDO_PART_W+:UNDO_PART_W] = undo_pending_select[part] ?
          undo_step[part*UNDO_PART_W+:UNDO_PART_W] : pending_step[part*UNDO_PART_W+:UNDO_PART_W];
      assign current_step_now[part*UNDO_PART_W+:UNDO_PART_W] = undo_current_select[part] ?
          undo_step[part*UNDO_PART_W+:UNDO_PART_W] : current_step[part*UNDO_PART_W+:UNDO_PART_W];
    end
  endgenerate
  wire pending_valid_now = undo_pending_select[0] ? undo_valid : pending_valid;
  wire current_valid_now = undo_current_select[0] ? undo_valid : current_valid;
  wire arm_go = cycle_pulse_delayed;
  wire arm_moves = arm_go && !current_valid_now;
  wire quarter_hit = {position_offset, 2'b00} >= {2'b00, cfg_icycle_len};
  wire quarter_open_next = arm_go ? !quarter_hit : (quarter_hit || cycle_pulse) ? 1'b0 : quarter_open;

  // The base of the add is chosen as the request is taken. A request taken
  // in the cycle of tb_cycle_pulse reaches the adder in the arm cycle: a
  // synchronization step then adds to the step being armed, and a register
  // step starts the next one from zero.
  reg request_seen;
  reg request_valid;
  reg request_sync;
  reg request_to_current;
  reg request_base_current;
  reg request_base_pending;
  reg [TIME_W-1:0] request_step;
  reg [1:0] spacing_refused;
  wire request_any = cfg_tb_corr_valid || sync_corr_valid;
  wire take_sync = sync_corr_valid && !request_seen;
  wire take_register = cfg_tb_corr_valid && !sync_corr_valid && !request_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seen         <= 1'b0;
      request_valid        <= 1'b0;
      request_sync         <= 1'b0;
      request_to_current   <= 1'b0;
      request_base_current <= 1'b0;
      request_base_pending <= 1'b0;
      request_step         <= {TIME_W{1'b0}};
      spacing_refused      <= 2'b00;
    end else begin
      request_seen <= request_any;
      request_valid <= take_sync || take_register;
      request_sync <= take_sync;
      request_to_current <= take_sync && (cycle_pulse || quarter_open_next);
      request_base_current <= take_sync && (cycle_pulse ? current_valid_now : quarter_open_next);
      request_base_pending    <= take_sync ? (cycle_pulse ? !current_valid_now : !quarter_open_next) :
          !(cycle_pulse && !current_valid_now);
      spacing_refused <= {
        sync_corr_valid && request_seen, cfg_tb_corr_valid && (sync_corr_valid || request_seen)
      };
      if (take_sync) begin
        request_step <= sync_corr_offset;
      end else if (take_register) begin
        request_step <= cfg_tb_corr_offset;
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
  localparam TOP_SPLIT = 45;
  localparam MIDDLE_W = TOP_SPLIT - SPLIT;
  localparam TOP_W = TIME_W - TOP_SPLIT;
  reg add_valid;
  reg add_sync;
  reg add_to_current;
  reg [SPLIT-1:0] add_sum_low;
  reg add_sum_carry;
  reg add_over_carry;
  reg add_under_carry;
  reg add_over_shift;
  reg add_under_shift;
  reg [MIDDLE_W:0] add_middle_sum;
  reg [MIDDLE_W:0] add_middle_sum_plus;
  reg [TOP_W-1:0] add_top_sum;
  reg [TOP_W-1:0] add_top_sum_plus;
  reg [HW-1:0] add_over_xor;
  reg [HW-2:0] add_over_majority;
  reg [HW-1:0] add_under_xor;
  reg [HW-2:0] add_under_majority;
  reg [XW-1:0] quarter_neg;
  reg [XW-1:0] quarter_less_one;
  wire [  TIME_W-1:0] request_base = (pending_step_now & {TIME_W{request_base_pending}}) |
      (current_step_now & {TIME_W{request_base_current}});

  // The lower parts, below bit SPLIT: the sum with its carry, and the
  // carries and shifted-out bits of the two carry-save sums. The split sits
  // well below bit 32 to leave room for the base choice ahead of the adder.
  function [SPLIT+4:0] lower_part;
    input [SPLIT-1:0] base;
    input [SPLIT-1:0] step;
    input [SPLIT-1:0] over_constant;
    input [SPLIT-1:0] under_constant;
    reg [SPLIT:0] sum;
    reg [SPLIT-1:0] over_xor, over_majority, under_xor, under_majority;
    begin
      sum = {1'b0, base} + {1'b0, step};
      over_xor = base ^ step ^ over_constant;
      over_majority = (base & step) | (base & over_constant) | (step & over_constant);
      under_xor = base ^ step ^ under_constant;
      under_majority = (base & step) | (base & under_constant) | (step & under_constant);
      lower_part = {
        sum,
        over_xor > ~{over_majority[SPLIT-2:0], 1'b0},
        under_xor > ~{under_majority[SPLIT-2:0], 1'b0},
        over_majority[SPLIT-1],
        under_majority[SPLIT-1]
      };
    end
  endfunction

  // the carry-save layer of the upper parts is taken here as well
  wire [HW-1:0] request_base_high_extended = {
    {2{request_base[TIME_W-1]}}, request_base[TIME_W-1:SPLIT]
  };
  wire [HW-1:0] request_step_high_extended = {
    {2{request_step[TIME_W-1]}}, request_step[TIME_W-1:SPLIT]
  };
  wire [HW-1:0] request_over_xor = request_base_high_extended ^ request_step_high_extended ^ quarter_neg[XW-1:SPLIT];
  wire [HW-2:0] request_over_majority = (request_base_high_extended[HW-2:0] & request_step_high_extended[HW-2:0]) |
      (request_base_high_extended[HW-2:0] & quarter_neg[XW-2:SPLIT]) |
      (request_step_high_extended[HW-2:0] & quarter_neg[XW-2:SPLIT]);
  wire [HW-1:0] request_under_xor = request_base_high_extended ^ request_step_high_extended ^ quarter_less_one[XW-1:SPLIT];
  wire [HW-2:0] request_under_majority = (request_base_high_extended[HW-2:0] & request_step_high_extended[HW-2:0]) |
      (request_base_high_extended[HW-2:0] & quarter_less_one[XW-2:SPLIT]) |
      (request_step_high_extended[HW-2:0] & quarter_less_one[XW-2:SPLIT]);

  // The upper part of the sum is added here in two pieces, each with and
  // without a carry in, and stage 2 only picks. A plain add of its 38 bits
  // in stage 2, before the writes of the waiting steps, left the whole top
  // short of the margin. The extra low bit of one in each operand makes
  // the carry in, so the two adds stay apart.
  wire [MIDDLE_W+1:0] middle_sum_plus =
      {1'b0, request_base[TOP_SPLIT-1:SPLIT], 1'b1} + {1'b0, request_step[TOP_SPLIT-1:SPLIT], 1'b1};
  wire [TOP_W:0] top_sum_plus = {request_base[TIME_W-1:TOP_SPLIT], 1'b1} + {request_step[TIME_W-1:TOP_SPLIT], 1'b1};
  // the low bits only carry in
  wire unused_carry_in = &{1'b0, middle_sum_plus[0], top_sum_plus[0]};

  wire [SPLIT+4:0] lower_pick = lower_part(
      request_base[SPLIT-1:0],
      request_step[SPLIT-1:0],
      quarter_neg[SPLIT-1:0],
      quarter_less_one[SPLIT-1:0]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid           <= 1'b0;
      add_sync            <= 1'b0;
      add_to_current      <= 1'b0;
      add_sum_low         <= {SPLIT{1'b0}};
      add_sum_carry       <= 1'b0;
      add_over_carry      <= 1'b0;
      add_under_carry     <= 1'b0;
      add_over_shift      <= 1'b0;
      add_under_shift     <= 1'b0;
      add_middle_sum      <= {(MIDDLE_W + 1) {1'b0}};
      add_middle_sum_plus <= {(MIDDLE_W + 1) {1'b0}};
      add_top_sum         <= {TOP_W{1'b0}};
      add_top_sum_plus    <= {TOP_W{1'b0}};
      add_over_xor        <= {HW{1'b0}};
      add_over_majority   <= {(HW - 1) {1'b0}};
      add_under_xor       <= {HW{1'b0}};
      add_under_majority  <= {(HW - 1) {1'b0}};
      quarter_neg         <= {XW{1'b0}};
      quarter_less_one    <= {XW{1'b0}};
    end else begin
      add_valid <= request_valid;
      add_sync <= request_sync;
      add_to_current <= request_to_current;
      {add_sum_carry, add_sum_low, add_over_carry, add_under_carry, add_over_shift,
       add_under_shift} <= lower_pick;
      add_middle_sum <= {1'b0, request_base[TOP_SPLIT-1:SPLIT]} + {1'b0, request_step[TOP_SPLIT-1:SPLIT]};
      add_middle_sum_plus <= middle_sum_plus[MIDDLE_W+1:1];
      add_top_sum <= request_base[TIME_W-1:TOP_SPLIT] + request_step[TIME_W-1:TOP_SPLIT];
      add_top_sum_plus <= top_sum_plus[TOP_W:1];
      add_over_xor <= request_over_xor;
      add_over_majority <= request_over_majority;
      add_under_xor <= request_under_xor;
      add_under_majority <= request_under_majority;
      quarter_neg <= {~{{(XW - 46) {1'b0}}, cfg_icycle_len} + 1'b1, 14'd0};
      quarter_less_one <= {{(XW - 46) {1'b0}}, cfg_icycle_len - 32'd1, 14'h3fff};
    end
  end

  // Add stage 2: the upper parts and the limit. The step is refused while
  // TT is enabled when S - Q is not negative or S + Q - 1 is negative.
  wire [HW-1:0] over_high = add_over_xor + {add_over_majority, add_over_shift} +
      {{(HW - 1) {1'b0}}, add_over_carry};
  wire [HW-1:0] under_high = add_under_xor + {add_under_majority, add_under_shift} +
      {{(HW - 1) {1'b0}}, add_under_carry};
  wire [MIDDLE_W:0] add_sum_middle = add_sum_carry ? add_middle_sum_plus : add_middle_sum;
  wire [TOP_W-1:0] add_sum_top = add_sum_middle[MIDDLE_W] ? add_top_sum_plus : add_top_sum;
  wire [TIME_W-1:0] add_sum = {add_sum_top, add_sum_middle[MIDDLE_W-1:0], add_sum_low};
  wire add_over = !over_high[HW-1] || under_high[HW-1];
  wire commit_current = add_valid && add_to_current;
  wire commit_pending = add_valid && !add_to_current;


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
  reg effective_go;
  reg effective_run;
  reg effective_ready;
  reg [NS_W-1:0] effective_base;
  reg effective_base_carry;
  reg [31:0] effective_low;
  reg effective_borrow;
  reg next_busy;
  wire [32:0] effective_low_diff = {1'b0, effective_base[15:0], 16'd0} - {1'b0, offset_reg[31:0]};

  // offset_next follows every change of current_step two cycles later, its lower
  // half first
  reg next_upper;
  reg next_carry;
  wire [32:0] offset_next_low = {1'b0, offset_reg[31:0]} + {1'b0, current_step[31:0]};
  wire [31:0] offset_next_high = offset_reg[63:32] + current_step[63:32] + {31'd0, next_carry};
  // current_step is written by a sum, an undo, the arm or an apply
  wire current_written = commit_current || (add_refused && undo_to_current) || arm_moves || apply_now;
  assign armed = current_valid && effective_ready && !next_busy && !(add_valid && add_to_current) &&
      !(add_refused && undo_to_current);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_step         <= {TIME_W{1'b0}};
      pending_valid        <= 1'b0;
      current_step         <= {TIME_W{1'b0}};
      current_valid        <= 1'b0;
      quarter_open         <= 1'b0;
      effective_go         <= 1'b0;
      effective_run        <= 1'b0;
      effective_ready      <= 1'b0;
      effective_base       <= {NS_W{1'b0}};
      effective_base_carry <= 1'b0;
      effective_low        <= 32'd0;
      effective_borrow     <= 1'b0;
      effective_reg        <= {TIME_W{1'b0}};
      next_busy            <= 1'b0;
      next_upper           <= 1'b0;
      next_carry           <= 1'b0;
      add_refused          <= 1'b0;
      undo_pending_select  <= {UNDO_COPIES{1'b0}};
      undo_current_select  <= {UNDO_COPIES{1'b0}};
      refused_sync         <= 1'b0;
      undo_to_current      <= 1'b0;
      undo_valid           <= 1'b0;
      undo_step            <= {TIME_W{1'b0}};
      offset_next          <= {TIME_W{1'b0}};
      offset_reg           <= {TIME_W{1'b0}};
    end else begin
      // undo of a refused sum
      if (add_refused && undo_to_current) begin
        current_step <= undo_step;
        current_valid <= undo_valid;
        next_busy <= 1'b1;
      end else if (add_refused) begin
        pending_step  <= undo_step;
        pending_valid <= undo_valid;
      end

      // the sum, and the copy of what it replaces; a sum for the pending
      // step written in the arm cycle lands in the current one
      add_refused <= add_valid && cfg_sc_tt_en && add_over;
      undo_pending_select <= {UNDO_COPIES{add_valid && cfg_sc_tt_en && add_over && !(add_to_current || arm_moves)}};
      undo_current_select <= {UNDO_COPIES{add_valid && cfg_sc_tt_en && add_over && (add_to_current || arm_moves)}};
      refused_sync <= add_sync;
      undo_to_current <= add_to_current || arm_moves;
      undo_valid <= add_to_current ? current_valid_now : pending_valid_now;
      undo_step <= add_to_current ? current_step_now : pending_step_now;
      if (commit_pending) begin
        pending_step  <= add_sum;
        pending_valid <= 1'b1;
      end
      if (commit_current) begin
        current_step <= add_sum;
        current_valid <= 1'b1;
        next_busy <= 1'b1;
      end

      // the quarter closes on cluster time and at the next cycle start
      quarter_open <= quarter_open_next;

      effective_go <= 1'b0;
      if (arm_moves && !commit_current) begin
        current_step <= commit_pending ? add_sum : pending_step_now;
        current_valid <= commit_pending || pending_valid_now;
        next_busy <= 1'b1;
        pending_step <= {TIME_W{1'b0}};
        pending_valid <= 1'b0;
      end
      if (arm_go) begin
        effective_go <= 1'b1;
        effective_ready <= 1'b0;
        {effective_base_carry, effective_base[31:0]} <= {1'b0, cycle_start[31:0]} + {2'b00, cfg_icycle_len[31:1]};
        effective_base[NS_W-1:32] <= cycle_start[NS_W-1:32];
      end

      // correction point in local time, eff = start + L/2 - offset, in halves
      effective_run <= effective_go;
      if (effective_go) begin
        effective_low <= effective_low_diff[31:0];
        effective_borrow <= effective_low_diff[32];
        effective_base[NS_W-1:32] <= effective_base[NS_W-1:32] + {{(NS_W - 33) {1'b0}}, effective_base_carry};
      end
      if (effective_run) begin
        effective_reg <= {
          effective_base[47:16] - offset_reg[63:32] - {31'd0, effective_borrow}, effective_low
        };
        effective_ready <= 1'b1;
      end

      // a write of current_step in either half restarts the two halves, and
      // next_busy stays set until both have followed it
      next_upper <= next_busy && !next_upper && !current_written;
      if (next_busy && !next_upper) begin
        offset_next[31:0] <= offset_next_low[31:0];
        next_carry        <= offset_next_low[32];
      end
      if (next_upper) begin
        offset_next[63:32] <= offset_next_high;
        if (!current_written) begin
          next_busy <= 1'b0;
        end
      end

      // apply at the first sample at or past eff
      if (apply_now) begin
        offset_reg <= offset_next;
        current_step <= {TIME_W{1'b0}};
        current_valid <= 1'b0;
      end

      // a load replaces the offset and drops every waiting step
      if (load_go) begin
        offset_reg    <= load_offset;
        offset_next   <= load_offset;
        current_step   <= {TIME_W{1'b0}};
        current_valid  <= 1'b0;
        pending_step  <= {TIME_W{1'b0}};
        pending_valid <= 1'b0;
        next_busy  <= 1'b0;
      end
    end
  end

  // Samples for the port time copies
  reg [4:0] sample_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_count          <= 5'd0;
      tb_sample_toggle      <= 1'b0;
      tb_sample_local       <= {TIME_W{1'b0}};
      tb_sample_offset      <= {TIME_W{1'b0}};
      tb_sample_offset_next <= {TIME_W{1'b0}};
      tb_sample_offset_eff  <= {TIME_W{1'b0}};
      tb_sample_rate        <= {RATE_W{1'b0}};
    end else begin
      sample_count <= sample_count + 1'b1;
      if ({1'b0, sample_count} == SMP_PERIOD - 6'd1) begin
        tb_sample_toggle <= ~tb_sample_toggle;
        tb_sample_local  <= local_s6;
        tb_sample_offset <= offset_s6;
        // while a waiting step is still being settled (its sum, its undo or
        // offset_next), the previous announcement stands
        if (!current_valid || armed) begin
          tb_sample_offset_next <= armed ? offset_next : offset_reg;
        end
        tb_sample_offset_eff <= effective_reg;
        tb_sample_rate       <= cfg_tb_rate;
      end
    end
  end

endmodule
