// Port-domain copy of local and cluster time. The copy advances by its
// own estimate of the port period every cycle and is steered by the time
// base's samples: each sample's error against the copy moves the phase by
// 1/32 of the error and the period by 1/4096 of it, so the one-cycle
// uncertainty of the synchronizer averages out as the capture phase
// sweeps. An error beyond four port periods loads the copy outright.
module als_port_time #(
    parameter [63:0] PERIOD = 64'd524288
) (
    clk,
    rst_n,
    smp_toggle,
    smp_local,
    smp_offset,
    smp_offset_next,
    smp_offset_eff,
    time_local,
    time_cluster,
    time_valid
);

  `include "als_params.vh"
  `include "als_port.vh"

  input wire clk;
  input wire rst_n;
  input wire smp_toggle;
  input wire [TIME_W-1:0] smp_local;
  input wire [TIME_W-1:0] smp_offset;
  input wire [TIME_W-1:0] smp_offset_next;
  input wire [TIME_W-1:0] smp_offset_eff;
  output wire [TIME_W-1:0] time_local;
  output reg [TIME_W-1:0] time_cluster;
  output reg time_valid;

  localparam EXT_TIME_W = TIME_W + PT_EXT_W;

  // A sample toggled at core edge t is seen in the cycle that starts at
  // the second port edge after t, on average 1.5 port periods later.
  localparam [TIME_W-1:0] SAMPLE_DELAY = PERIOD + (PERIOD >> 1);
  localparam [TIME_W-1:0] ACQUIRE_LIMIT = PERIOD << 2;
  localparam [PT_FREQ_W-1:0] FREQ_NOMINAL = {
    PERIOD[PT_FREQ_W-PT_FREQ_FRAC_W+FRAC_W-1:0], {PT_FREQ_FRAC_W - FRAC_W{1'b0}}
  };

  wire                  toggle_sync;
  reg                   toggle_seen;
  reg  [           1:0] prime_count;
  wire                  sample_new;

  reg  [EXT_TIME_W-1:0] local_ext;
  reg  [ PT_FREQ_W-1:0] freq;
  reg  [    TIME_W-1:0] offset_cur;
  reg  [    TIME_W-1:0] offset_next;
  reg  [    TIME_W-1:0] offset_eff;
  reg                   offset_reached;
  reg  [    TIME_W-1:0] sample_target;
  reg  [    TIME_W-1:0] err_q;
  reg                   err_valid;
  reg                   locked;

  wire [    TIME_W-1:0] sample_err;
  wire                  err_small;
  wire [EXT_TIME_W-1:0] step_nominal;
  wire [EXT_TIME_W-1:0] step_phase;
  wire [ PT_FREQ_W-1:0] step_freq;
  reg  [EXT_TIME_W-1:0] local_ext_next;
  wire [    TIME_W-1:0] local_next;
  wire [    TIME_W-1:0] offset_sel;
  wire [    TIME_W-1:0] eff_diff;

  assign time_local = local_ext[EXT_TIME_W-1:PT_EXT_W];

  // Sample arrival
  als_sync_bit u_toggle_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (smp_toggle),
      .q    (toggle_sync)
  );

  // The synchronizer leaves reset at zero whatever the toggle is, so the
  // first cycles after reset take no sample.
  assign sample_new = (toggle_sync ^ toggle_seen) & (prime_count == 2'd3);

  // The sample bus has been stable since its toggle and stays so for
  // SAMPLE_HOLD_CYCLES core cycles, far longer than the synchronizer
  // delay, so it is captured here without a synchronizer of its own.
  assign sample_err = time_local - smp_local - SAMPLE_DELAY;

  // Loop filter
  assign err_small = (err_q[TIME_W-1] ? (~err_q + 1'b1) : err_q) < ACQUIRE_LIMIT;
  // freq and the extended copy share the same 2^-32 ns unit
  assign step_nominal = {{EXT_TIME_W - PT_FREQ_W{1'b0}}, freq};
  assign step_phase = {{PT_EXT_W{err_q[TIME_W-1]}}, err_q} << (PT_EXT_W - PT_PHASE_SHIFT);
  assign step_freq = {{PT_FREQ_W - PT_ERR_W{err_q[PT_ERR_W-1]}}, err_q[PT_ERR_W-1:0]} << (PT_FREQ_FRAC_W - FRAC_W - PT_FREQ_SHIFT);

  always @(*) begin
    if (err_valid & (~locked | ~err_small)) begin
      local_ext_next = {sample_target, {PT_EXT_W{1'b0}}} + (step_nominal << 1);
    end else if (err_valid) begin
      local_ext_next = local_ext + step_nominal - step_phase;
    end else begin
      local_ext_next = local_ext + step_nominal;
    end
  end

  assign local_next = local_ext_next[EXT_TIME_W-1:PT_EXT_W];

  // Offset in force: switches to the next offset once local time has
  // reached its effective time, one port cycle after the core at most
  assign eff_diff   = local_next - offset_eff;
  assign offset_sel = offset_reached ? offset_next : offset_cur;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_seen    <= 1'b0;
      prime_count    <= 2'd0;
      local_ext      <= {EXT_TIME_W{1'b0}};
      freq           <= FREQ_NOMINAL;
      offset_cur     <= {TIME_W{1'b0}};
      offset_next    <= {TIME_W{1'b0}};
      offset_eff     <= {TIME_W{1'b0}};
      offset_reached <= 1'b0;
      sample_target  <= {TIME_W{1'b0}};
      err_q          <= {TIME_W{1'b0}};
      err_valid      <= 1'b0;
      locked         <= 1'b0;
      time_cluster   <= {TIME_W{1'b0}};
      time_valid     <= 1'b0;
    end else begin
      toggle_seen <= toggle_sync;
      if (prime_count != 2'd3) begin
        prime_count <= prime_count + 1'b1;
      end
      err_valid <= sample_new;
      if (sample_new) begin
        err_q         <= sample_err;
        sample_target <= smp_local + SAMPLE_DELAY;
        offset_cur    <= smp_offset;
        offset_next   <= smp_offset_next;
        offset_eff    <= smp_offset_eff;
      end

      if (err_valid) begin
        locked <= 1'b1;
        if (locked & err_small) begin
          freq <= freq - step_freq;
        end
      end

      local_ext      <= local_ext_next;
      offset_reached <= ~eff_diff[TIME_W-1];
      time_cluster   <= local_next + offset_sel;
      // A load after the time base restarted (core reset) steps the copy,
      // so it is flagged invalid for that cycle
      time_valid     <= locked & ~(err_valid & ~err_small);
    end
  end

endmodule
