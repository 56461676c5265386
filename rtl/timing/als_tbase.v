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
    cfg_tb_corr_valid,
    cfg_tb_corr_offset,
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
  input wire cfg_tb_corr_valid;
  input wire [TIME_W-1:0] cfg_tb_corr_offset;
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
  reg  [           ACC_LO_W-1:0] acc_lo;
  reg                            acc_carry;
  reg  [           ACC_HI_W-1:0] acc_hi;
  reg  [ACC_LO_W-ACC_DROP_W-1:0] acc_lo_d;
  wire [             ACC_LO_W:0] acc_lo_sum = {1'b0, acc_lo} + {1'b0, cfg_tb_rate};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_lo    <= {ACC_LO_W{1'b0}};
      acc_carry <= 1'b0;
      acc_hi    <= {ACC_HI_W{1'b0}};
      acc_lo_d  <= {(ACC_LO_W - ACC_DROP_W) {1'b0}};
    end else begin
      acc_lo    <= acc_lo_sum[ACC_LO_W-1:0];
      acc_carry <= acc_lo_sum[ACC_LO_W];
      acc_hi    <= acc_hi + {{(ACC_HI_W - 1) {1'b0}}, acc_carry};
      acc_lo_d  <= acc_lo[ACC_LO_W-1:ACC_DROP_W];
    end
  end

  // {acc_hi, acc_lo_d} is the accumulator value of the previous cycle, with
  // the fraction cut to 16 bits
  wire [FULL_NS_W+FRAC_W-1:0] loc_full = {acc_hi, acc_lo_d};
  wire [          TIME_W-1:0] loc_short = loc_full[TIME_W-1:0];
  wire [                15:0] loc_top = loc_full[FULL_NS_W+FRAC_W-1-:16];

  // Offset state
  reg  [          TIME_W-1:0] off_reg;
  reg                         armed;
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
  reg  [ICYCLE_W-1:0] cyc_num;
  reg  [    NS_W-1:0] cyc_start;
  reg  [    NS_W-1:0] cyc_next;
  reg                 cyc_pulse;
  reg  [    NS_W-1:0] cyc_sum;
  reg  [LAUNCH_W-1:0] clu_s7;
  reg  [        31:0] ofs_lo;
  reg                 ofs_borrow;
  reg  [   NS_W-33:0] ofs_clu_hi;
  reg  [   NS_W-33:0] ofs_start_hi;
  wire [    NS_W-1:0] clu_ns_s6 = clu_s6[TIME_W-1:FRAC_W];
  wire [    NS_W-1:0] cross_diff = clu_ns_s6 - cyc_next;
  wire                cyc_cross = !cross_diff[NS_W-1];
  wire                cyc_take = cyc_cross && cyc_next != cyc_start;
  wire [        32:0] start_lo = {1'b0, clu_ns_s6[31:0]} - {1'b0, cyc_start[31:0]};
  wire [        32:0] next_lo = {1'b0, clu_ns_s6[31:0]} - {1'b0, cyc_next[31:0]};
  wire [    NS_W-1:0] len_ns = {{(NS_W - 32) {1'b0}}, cfg_icycle_len};

  // Outside a crossing the next boundary is reloaded from a registered sum,
  // so the crossing decision selects sums rather than adder inputs. That sum
  // is stale in the cycle after a crossing, where the boundary holds.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_num      <= {ICYCLE_W{1'b0}};
      cyc_start    <= {NS_W{1'b0}};
      cyc_next     <= {NS_W{1'b0}};
      cyc_pulse    <= 1'b0;
      cyc_sum      <= {NS_W{1'b0}};
      clu_s7       <= {LAUNCH_W{1'b0}};
      ofs_lo       <= 32'd0;
      ofs_borrow   <= 1'b0;
      ofs_clu_hi   <= {(NS_W - 32) {1'b0}};
      ofs_start_hi <= {(NS_W - 32) {1'b0}};
    end else begin
      clu_s7       <= clu_ns_s6[LAUNCH_W-1:0];
      ofs_lo       <= cyc_take ? next_lo[31:0] : start_lo[31:0];
      ofs_borrow   <= cyc_take ? next_lo[32] : start_lo[32];
      ofs_clu_hi   <= clu_ns_s6[NS_W-1:32];
      ofs_start_hi <= cyc_take ? cyc_next[NS_W-1:32] : cyc_start[NS_W-1:32];
      cyc_pulse    <= 1'b0;
      cyc_sum      <= cyc_start + len_ns;
      if (cyc_take) begin
        cyc_num   <= cyc_num + 1'b1;
        cyc_start <= cyc_next;
        cyc_next  <= cyc_next + len_ns;
        cyc_pulse <= 1'b1;
      end else if (!cyc_pulse) begin
        cyc_next <= cyc_sum;
      end
    end
  end

  assign tb_cycle_num   = cyc_num;
  assign tb_cycle_start = {cyc_start, {FRAC_W{1'b0}}};
  assign tb_cycle_pulse = cyc_pulse;

  // Position inside the cycle, clamped at zero after a backward step. The
  // low half of clu_s7 - cyc_start was taken a cycle early, against the
  // start that the crossing decision was about to load, and the upper half
  // is finished here with its borrow.
  wire [NS_W-33:0] ofs_hi = ofs_clu_hi - ofs_start_hi - {{(NS_W - 33) {1'b0}}, ofs_borrow};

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

  // Step requests add up, split in two halves
  reg               req_v1;
  reg  [TIME_W-1:0] req_val;
  reg               req_v2;
  reg               req_c2;
  reg  [TIME_W-1:0] pend_step;
  reg               pend_valid;
  wire [      32:0] pend_lo_sum = {1'b0, pend_step[31:0]} + {1'b0, req_val[31:0]};
  wire              adding = req_v1 || req_v2;

  // Arming, three stages after the cycle pulse
  reg               arm_want;
  reg               arm_s1;
  reg               arm_s2;
  reg  [      31:0] nxt_lo;
  reg               nxt_c;
  reg  [      31:0] arm_step_hi;
  reg  [  NS_W-1:0] eff_base;
  reg  [      31:0] eff_lo;
  reg               eff_b;
  wire              arm_go = arm_want && !adding && pend_valid && !armed && !arm_s1 && !arm_s2;
  wire [      32:0] nxt_lo_sum = {1'b0, off_reg[31:0]} + {1'b0, pend_step[31:0]};
  wire [      32:0] eff_lo_diff = {1'b0, eff_base[15:0], 16'd0} - {1'b0, off_reg[31:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_v1      <= 1'b0;
      req_val     <= {TIME_W{1'b0}};
      req_v2      <= 1'b0;
      req_c2      <= 1'b0;
      pend_step   <= {TIME_W{1'b0}};
      pend_valid  <= 1'b0;
      arm_want    <= 1'b0;
      arm_s1      <= 1'b0;
      arm_s2      <= 1'b0;
      nxt_lo      <= 32'd0;
      nxt_c       <= 1'b0;
      arm_step_hi <= 32'd0;
      eff_base    <= {NS_W{1'b0}};
      eff_lo      <= 32'd0;
      eff_b       <= 1'b0;
      armed       <= 1'b0;
      off_next    <= {TIME_W{1'b0}};
      eff_reg     <= {TIME_W{1'b0}};
      off_reg     <= {TIME_W{1'b0}};
    end else begin
      // request accumulation
      req_v1 <= cfg_tb_corr_valid;
      if (cfg_tb_corr_valid) begin
        req_val <= cfg_tb_corr_offset;
      end
      req_v2 <= req_v1;
      if (req_v1) begin
        pend_step[31:0] <= pend_lo_sum[31:0];
        req_c2          <= pend_lo_sum[32];
      end
      if (req_v2) begin
        pend_step[63:32] <= pend_step[63:32] + req_val[63:32] + {31'd0, req_c2};
        pend_valid       <= 1'b1;
      end

      // arming
      arm_s1 <= 1'b0;
      if (cyc_pulse) begin
        arm_want <= 1'b1;
      end
      if (arm_go) begin
        arm_want    <= 1'b0;
        arm_s1      <= 1'b1;
        nxt_lo      <= nxt_lo_sum[31:0];
        nxt_c       <= nxt_lo_sum[32];
        arm_step_hi <= pend_step[63:32];
        eff_base    <= cyc_start + {{(NS_W - 31) {1'b0}}, cfg_icycle_len[31:1]};
        pend_step   <= {TIME_W{1'b0}};
        pend_valid  <= 1'b0;
      end else if (arm_want && !pend_valid && !adding) begin
        arm_want <= 1'b0;
      end
      arm_s2 <= arm_s1;
      if (arm_s1) begin
        off_next <= {off_reg[63:32] + arm_step_hi + {31'd0, nxt_c}, nxt_lo};
        eff_lo   <= eff_lo_diff[31:0];
        eff_b    <= eff_lo_diff[32];
      end
      if (arm_s2) begin
        eff_reg <= {eff_base[47:16] - off_reg[63:32] - {31'd0, eff_b}, eff_lo};
        armed   <= 1'b1;
      end

      // apply at the first sample at or past eff
      if (apply_now) begin
        off_reg <= off_next;
        armed   <= 1'b0;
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
        tb_smp_toggle      <= ~tb_smp_toggle;
        tb_smp_local       <= loc_s6;
        tb_smp_offset      <= off_s6;
        tb_smp_offset_next <= armed ? off_next : off_reg;
        tb_smp_offset_eff  <= eff_reg;
        tb_smp_rate        <= cfg_tb_rate;
      end
    end
  end

endmodule
