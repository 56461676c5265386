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
    sample_toggle,
    sample_local,
    sample_offset,
    sample_offset_next,
    sample_offset_effective,
    time_local,
    time_cluster,
    time_valid
);

  `include "als_params.vh"
  `include "als_port.vh"

  input wire clk;
  input wire rst_n;
  input wire sample_toggle;
  input wire [TIME_W-1:0] sample_local;
  input wire [TIME_W-1:0] sample_offset;
  input wire [TIME_W-1:0] sample_offset_next;
  input wire [TIME_W-1:0] sample_offset_effective;
  output wire [TIME_W-1:0] time_local;
  output reg [TIME_W-1:0] time_cluster;
  output reg time_valid;

  localparam EXTENDED_TIME_W = TIME_W + PORT_TIME_EXTRA_W;
  localparam LOAD_COPIES = 4;
  localparam REACHED_COPIES = 4;
  localparam LOAD_BITS_PER_COPY = (EXTENDED_TIME_W + LOAD_COPIES - 1) / LOAD_COPIES;
  localparam REACHED_BITS_PER_COPY = (TIME_W + REACHED_COPIES - 1) / REACHED_COPIES;

  // A sample toggled at core edge t is seen in the cycle that starts at
  // the second port edge after t, on average 1.5 port periods later.
  localparam [TIME_W-1:0] SAMPLE_DELAY = PERIOD + (PERIOD >> 1);
  localparam [TIME_W-1:0] ACQUIRE_LIMIT = PERIOD << 2;
  localparam [PORT_TIME_STEP_W-1:0] CYCLE_STEP_NOMINAL = {
    PERIOD[PORT_TIME_STEP_W-PORT_TIME_STEP_FRACTION_W+FRAC_W-1:0],
    {PORT_TIME_STEP_FRACTION_W - FRAC_W{1'b0}}
  };

  wire                        toggle_sync;
  reg                         toggle_seen;
  reg  [                 1:0] prime_count;
  wire                        sample_new;

  reg  [ EXTENDED_TIME_W-1:0] local_extended;
  reg  [PORT_TIME_STEP_W-1:0] cycle_step;
  reg  [          TIME_W-1:0] offset_current;
  reg  [          TIME_W-1:0] offset_next;
  reg  [          TIME_W-1:0] offset_effective;
  reg  [ EXTENDED_TIME_W-1:0] load_extended_s1;
  reg  [          TIME_W-1:0] sample_error_s1;
  reg                         sample_error_small_s1;
  reg                         sample_error_valid;
  reg                         locked;

  // Copies of the two selects that reach every bit of the copy's sums, so
  // that no select drives more than about twenty pins; keep holds them apart
  (* keep *)reg  [     LOAD_COPIES-1:0] load_s1;
  (* keep *)reg  [  REACHED_COPIES-1:0] offset_reached;

  wire [          TIME_W-1:0] sample_error;
  wire [          TIME_W-1:0] sample_error_magnitude;
  wire                        sample_error_small;
  wire                        load_next;
  wire [ EXTENDED_TIME_W-1:0] step_nominal;
  wire [ EXTENDED_TIME_W-1:0] step_phase;
  wire [PORT_TIME_STEP_W-1:0] step_frequency;
  wire [PORT_TIME_STEP_W-1:0] cycle_step_next;
  wire [ EXTENDED_TIME_W-1:0] local_extended_next;
  wire [ EXTENDED_TIME_W-1:0] local_extended_step;
  // only the whole ns of these two sums are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ EXTENDED_TIME_W-1:0] cluster_extended_step;
  wire [ EXTENDED_TIME_W-1:0] difference_extended_step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          TIME_W-1:0] load_local;
  wire [          TIME_W-1:0] offset_select;
  wire [          TIME_W-1:0] effective_difference;
  wire [          TIME_W-1:0] cluster_next;

  assign time_local = local_extended[EXTENDED_TIME_W-1:PORT_TIME_EXTRA_W];

  // Sample arrival
  als_sync_bit u_toggle_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sample_toggle),
      .q    (toggle_sync)
  );

  // The synchronizer leaves reset at zero whatever the toggle is, so the
  // first cycles after reset take no sample.
  assign sample_new = (toggle_sync ^ toggle_seen) & (prime_count == 2'd3);

  // The sample bus has been stable since its toggle and stays so for
  // SAMPLE_HOLD_CYCLES core cycles, far longer than the synchronizer
  // delay, so it is captured here without a synchronizer of its own.
  assign sample_error = time_local - sample_local - SAMPLE_DELAY;

  // The size check and the load decision are registered with the error,
  // because a select taken late ahead of the copy's sums missed the XGMII
  // period in the whole top
  assign sample_error_magnitude = sample_error[TIME_W-1] ? (~sample_error + 1'b1) : sample_error;
  assign sample_error_small = sample_error_magnitude < ACQUIRE_LIMIT;
  assign load_next = sample_new & ~((locked | sample_error_valid) & sample_error_small);

  // Loop filter
  // cycle_step and the extended copy share the same 2^-32 ns unit. The
  // error register is cleared between samples, so the phase step is zero
  // there and the sums need no select of their own.
  assign step_nominal = {{EXTENDED_TIME_W - PORT_TIME_STEP_W{1'b0}}, cycle_step};
  assign step_phase = {{PORT_TIME_EXTRA_W{sample_error_s1[TIME_W-1]}}, sample_error_s1} << (PORT_TIME_EXTRA_W - PORT_TIME_PHASE_SHIFT);
  assign step_frequency = {{PORT_TIME_STEP_W - PORT_TIME_ERROR_W{sample_error_s1[PORT_TIME_ERROR_W-1]}}, sample_error_s1[PORT_TIME_ERROR_W-1:0]} << (PORT_TIME_STEP_FRACTION_W - FRAC_W - PORT_TIME_STEP_SHIFT);
  assign cycle_step_next = (sample_error_valid & locked & sample_error_small_s1) ? cycle_step - step_frequency : cycle_step;

  // Offset in force: switches to the next offset once local time has
  // reached its effective time, one port cycle after the core at most
  genvar copy;
  generate
    for (copy = 0; copy < REACHED_COPIES; copy = copy + 1) begin : g_offset_select
      localparam LOW = copy * REACHED_BITS_PER_COPY;
      localparam WIDTH = (LOW + REACHED_BITS_PER_COPY > TIME_W) ? TIME_W - LOW : REACHED_BITS_PER_COPY;
      assign offset_select[LOW+:WIDTH] = offset_reached[copy] ? offset_next[LOW+:WIDTH] : offset_current[LOW+:WIDTH];
    end
  endgenerate

  // Next copy, cluster time and distance to the effective time. Each sum
  // takes its offset at bit 16 of the extended copy, so that the three
  // run side by side from registers instead of one behind another.
  assign local_extended_step = local_extended + step_nominal - step_phase;
  assign cluster_extended_step = local_extended + step_nominal - step_phase + {offset_select, {PORT_TIME_EXTRA_W{1'b0}}};
  assign difference_extended_step = local_extended + step_nominal - step_phase - {offset_effective, {PORT_TIME_EXTRA_W{1'b0}}};
  assign load_local = load_extended_s1[EXTENDED_TIME_W-1:PORT_TIME_EXTRA_W];

  generate
    for (copy = 0; copy < LOAD_COPIES; copy = copy + 1) begin : g_load_select
      localparam LOW = copy * LOAD_BITS_PER_COPY;
      localparam WIDTH = (LOW + LOAD_BITS_PER_COPY > EXTENDED_TIME_W) ? EXTENDED_TIME_W - LOW : LOAD_BITS_PER_COPY;
      assign local_extended_next[LOW+:WIDTH] = load_s1[copy] ? load_extended_s1[LOW+:WIDTH] : local_extended_step[LOW+:WIDTH];
    end
  endgenerate

  assign cluster_next = load_s1[0] ? load_local + offset_select : cluster_extended_step[EXTENDED_TIME_W-1:PORT_TIME_EXTRA_W];
  assign effective_difference = load_s1[1] ? load_local - offset_effective :
      difference_extended_step[EXTENDED_TIME_W-1:PORT_TIME_EXTRA_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_seen           <= 1'b0;
      prime_count           <= 2'd0;
      local_extended        <= {EXTENDED_TIME_W{1'b0}};
      cycle_step            <= CYCLE_STEP_NOMINAL;
      offset_current        <= {TIME_W{1'b0}};
      offset_next           <= {TIME_W{1'b0}};
      offset_effective      <= {TIME_W{1'b0}};
      offset_reached        <= {REACHED_COPIES{1'b0}};
      load_extended_s1      <= {EXTENDED_TIME_W{1'b0}};
      load_s1               <= {LOAD_COPIES{1'b0}};
      sample_error_s1       <= {TIME_W{1'b0}};
      sample_error_small_s1 <= 1'b0;
      sample_error_valid    <= 1'b0;
      locked                <= 1'b0;
      time_cluster          <= {TIME_W{1'b0}};
      time_valid            <= 1'b0;
    end else begin
      toggle_seen <= toggle_sync;
      if (prime_count != 2'd3) begin
        prime_count <= prime_count + 1'b1;
      end
      sample_error_valid <= sample_new;
      sample_error_s1    <= sample_new ? sample_error : {TIME_W{1'b0}};
      load_s1            <= {LOAD_COPIES{load_next}};
      if (sample_new) begin
        sample_error_small_s1 <= sample_error_small;
        // a load lands two cycles after the sample
        load_extended_s1 <= {sample_local + SAMPLE_DELAY, {PORT_TIME_EXTRA_W{1'b0}}} +
            ({{EXTENDED_TIME_W - PORT_TIME_STEP_W{1'b0}}, cycle_step_next} << 1);
        offset_current <= sample_offset;
        offset_next <= sample_offset_next;
        offset_effective <= sample_offset_effective;
      end

      if (sample_error_valid) begin
        locked <= 1'b1;
      end
      cycle_step     <= cycle_step_next;

      local_extended <= local_extended_next;
      offset_reached <= {REACHED_COPIES{~effective_difference[TIME_W-1]}};
      time_cluster   <= cluster_next;
      // A load after the time base restarted (core reset) steps the copy,
      // so it is flagged invalid for that cycle
      time_valid     <= locked & ~load_s1[2];
    end
  end

endmodule
