// Synchronization state machine. The control side reports what its frames
// and window closes mean (a coldstart taken, an acknowledge on a time line,
// an integration, a sent acknowledge, a refused load, the in and out counts
// of a closed window), and this module moves the state, runs the timers
// and the clique checks, and reports every state entered and every clique
// found.
module als_sync_fsm (
    clk,
    rst_n,
    cfg_en,
    cfg_cs_en,
    cfg_restart_pulse,
    cfg_sync_min,
    cfg_listen_cycles,
    cfg_tentative_cycles,
    cfg_stable_cycles,
    tb_cycle_pulse,
    event_coldstart,
    event_acknowledge,
    event_integrate,
    event_acknowledge_sent,
    event_load_refused,
    check_valid,
    check_in,
    check_out,
    state,
    status_good,
    coldstart_due,
    listen_entered,
    restart_clear,
    state_changed,
    clique_valid,
    clique_kind
);

  `include "als_params.vh"
  `include "als_sync.vh"

  localparam COUNT_W = 5;

  input wire clk;
  input wire rst_n;
  input wire cfg_en;
  input wire cfg_cs_en;
  input wire cfg_restart_pulse;
  input wire [SYNC_THRESH_W-1:0] cfg_sync_min;
  input wire [SYNC_TIMER_W-1:0] cfg_listen_cycles;
  input wire [SYNC_TIMER_W-1:0] cfg_tentative_cycles;
  input wire [SYNC_TIMER_W-1:0] cfg_stable_cycles;
  input wire tb_cycle_pulse;
  input wire event_coldstart;
  input wire event_acknowledge;
  input wire event_integrate;
  input wire event_acknowledge_sent;
  input wire event_load_refused;
  input wire check_valid;
  input wire [COUNT_W-1:0] check_in;
  input wire [COUNT_W-1:0] check_out;
  output reg [SYNC_STATE_W-1:0] state;
  output reg [7:0] status_good;
  output wire coldstart_due;
  output wire listen_entered;
  output wire restart_clear;
  output reg state_changed;
  output reg clique_valid;
  output reg clique_kind;

  reg [SYNC_TIMER_W-1:0] listen_count;
  reg [SYNC_TIMER_W-1:0] tentative_count;

  // Timers of 0 act as 1
  wire [SYNC_TIMER_W-1:0] listen_limit = cfg_listen_cycles == 8'd0 ? 8'd1 : cfg_listen_cycles;
  wire [SYNC_TIMER_W-1:0] tentative_limit = cfg_tentative_cycles == 8'd0 ? 8'd1 : cfg_tentative_cycles;
  wire [SYNC_TIMER_W-1:0] stable_limit = cfg_stable_cycles == 8'd0 ? 8'd1 : cfg_stable_cycles;

  // Clique checks of a closed window
  wire synced = state == SYNC_TENTATIVE || state == SYNC_STABLE;
  wire check_run = check_valid && synced;
  wire clique_asynchronous = check_run && check_out > check_in;
  wire clique_synchronous = check_run && !clique_asynchronous && state == SYNC_STABLE &&
      {{(COUNT_W - SYNC_THRESH_W) {1'b0}}, cfg_sync_min} > check_in;
  wire check_good = {{(COUNT_W - SYNC_THRESH_W) {1'b0}}, cfg_sync_min} <= check_in;

  // Events that may arrive in any state are already filtered by the
  // control side to the states that take them
  wire restart = cfg_restart_pulse && cfg_en && state != SYNC_DISABLED;
  wire start = cfg_en && state == SYNC_DISABLED;
  wire listen_expired = state == SYNC_LISTEN && cfg_cs_en && tb_cycle_pulse &&
      listen_count + 1'b1 >= listen_limit;
  wire frame_event = event_coldstart || event_acknowledge || event_integrate || event_acknowledge_sent;

  reg [SYNC_STATE_W-1:0] state_next;
  reg back_to_listen;

  always @(*) begin
    state_next = state;
    back_to_listen = 1'b0;
    if (!cfg_en) begin
      state_next = SYNC_DISABLED;
    end else if (start || restart || event_load_refused) begin
      state_next = SYNC_LISTEN;
      back_to_listen = 1'b1;
    end else if (event_coldstart) begin
      state_next = SYNC_ACKED;
    end else if (event_integrate) begin
      state_next = SYNC_STABLE;
    end else if (event_acknowledge || event_acknowledge_sent) begin
      state_next = SYNC_TENTATIVE;
    end else if (clique_asynchronous || clique_synchronous) begin
      state_next = SYNC_LISTEN;
      back_to_listen = 1'b1;
    end else if (check_run && state == SYNC_TENTATIVE) begin
      if (check_good && status_good + 1'b1 >= stable_limit) begin
        state_next = SYNC_STABLE;
      end else if (!check_good && tentative_count + 1'b1 >= tentative_limit) begin
        state_next = SYNC_LISTEN;
        back_to_listen = 1'b1;
      end
    end else if (tb_cycle_pulse) begin
      if (listen_expired) begin
        state_next = SYNC_CS_SENT;
      end else if (state == SYNC_CS_SENT) begin
        state_next = SYNC_CS_WAIT;
      end else if (state == SYNC_CS_WAIT) begin
        state_next = SYNC_LISTEN;
        back_to_listen = 1'b1;
      end
    end
  end

  assign coldstart_due  = state_next == SYNC_CS_SENT && state != SYNC_CS_SENT;
  assign listen_entered = back_to_listen;
  assign restart_clear  = !cfg_en || restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= SYNC_DISABLED;
      status_good     <= 8'd0;
      listen_count    <= {SYNC_TIMER_W{1'b0}};
      tentative_count <= {SYNC_TIMER_W{1'b0}};
      state_changed   <= 1'b0;
      clique_valid    <= 1'b0;
      clique_kind     <= 1'b0;
    end else begin
      state <= state_next;
      state_changed <= state_next != state;
      clique_valid  <= cfg_en && !start && !restart && !frame_event &&
          (clique_asynchronous || clique_synchronous);
      clique_kind <= clique_asynchronous ? SYNC_CLIQUE_ASYNCHRONOUS : SYNC_CLIQUE_SYNCHRONOUS;

      // Listen timer
      if (state_next != SYNC_LISTEN || back_to_listen) begin
        listen_count <= {SYNC_TIMER_W{1'b0}};
      end else if (tb_cycle_pulse && cfg_cs_en) begin
        listen_count <= listen_count + 1'b1;
      end

      // Good cycles in a row and bad cycles while tentative
      if (state_next != SYNC_TENTATIVE || state != SYNC_TENTATIVE || event_acknowledge ||
          event_acknowledge_sent) begin
        status_good     <= 8'd0;
        tentative_count <= {SYNC_TIMER_W{1'b0}};
      end else if (check_run && !frame_event) begin
        if (check_good) begin
          status_good <= status_good + 1'b1;
        end else begin
          status_good     <= 8'd0;
          tentative_count <= tentative_count + 1'b1;
        end
      end
    end
  end

endmodule
