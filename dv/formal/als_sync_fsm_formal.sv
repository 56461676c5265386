// Formal harness of the synchronization state machine
module als_sync_fsm_formal (
    input wire clk,
    input wire cfg_en,
    input wire cfg_cs_en,
    input wire cfg_restart_pulse,
    input wire [4:0] cfg_sync_min,
    input wire [7:0] cfg_listen_cycles,
    input wire [7:0] cfg_tentative_cycles,
    input wire [7:0] cfg_stable_cycles,
    input wire tb_cycle_pulse,
    input wire event_coldstart,
    input wire event_acknowledge,
    input wire event_integrate,
    input wire event_acknowledge_sent,
    input wire event_load_refused,
    input wire check_valid,
    input wire [4:0] check_in,
    input wire [4:0] check_out
);

  `include "als_params.vh"
  `include "als_sync.vh"

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [2:0] state;
  wire [7:0] status_good;
  wire coldstart_due;
  wire listen_entered;
  wire restart_clear;
  wire state_changed;
  wire clique_valid;
  wire clique_kind;

  als_sync_fsm u_fsm (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_en                (cfg_en),
      .cfg_cs_en             (cfg_cs_en),
      .cfg_restart_pulse     (cfg_restart_pulse),
      .cfg_sync_min          (cfg_sync_min),
      .cfg_listen_cycles     (cfg_listen_cycles),
      .cfg_tentative_cycles  (cfg_tentative_cycles),
      .cfg_stable_cycles     (cfg_stable_cycles),
      .tb_cycle_pulse        (tb_cycle_pulse),
      .event_coldstart       (event_coldstart),
      .event_acknowledge     (event_acknowledge),
      .event_integrate       (event_integrate),
      .event_acknowledge_sent(event_acknowledge_sent),
      .event_load_refused    (event_load_refused),
      .check_valid           (check_valid),
      .check_in              (check_in),
      .check_out             (check_out),
      .state                 (state),
      .status_good           (status_good),
      .coldstart_due         (coldstart_due),
      .listen_entered        (listen_entered),
      .restart_clear         (restart_clear),
      .state_changed         (state_changed),
      .clique_valid          (clique_valid),
      .clique_kind           (clique_kind)
  );

  // Events of the control side, each only in the states where the
  // specification gives it a meaning
  wire in_listen = state == SYNC_LISTEN;
  wire in_sent = state == SYNC_CS_SENT;
  wire in_wait = state == SYNC_CS_WAIT;
  wire in_acked = state == SYNC_ACKED;
  wire in_tentative = state == SYNC_TENTATIVE;
  wire in_stable = state == SYNC_STABLE;

  always @(*) begin
    if (rst_n) begin
      assume (!event_coldstart || (cfg_cs_en && (in_listen || in_sent || in_wait || in_tentative)));
      assume (!event_acknowledge || in_listen || in_wait || in_tentative);
      assume (!event_integrate || in_listen || in_sent || in_wait);
      assume (!event_acknowledge_sent || in_acked);
    end
  end

  // Previous state and events
  reg checked = 1'b0;
  reg [2:0] was;
  reg was_en;
  reg was_cs_en;
  reg was_restart;
  reg was_cycle;
  reg was_coldstart;
  reg was_acknowledge;
  reg was_integrate;
  reg was_acknowledge_sent;
  reg was_refused;
  reg was_check;

  always @(posedge clk) begin
    checked <= rst_n;
    was <= state;
    was_en <= cfg_en;
    was_cs_en <= cfg_cs_en;
    was_restart <= cfg_restart_pulse;
    was_cycle <= tb_cycle_pulse;
    was_coldstart <= event_coldstart;
    was_acknowledge <= event_acknowledge;
    was_integrate <= event_integrate;
    was_acknowledge_sent <= event_acknowledge_sent;
    was_refused <= event_load_refused;
    was_check <= check_valid;
  end

  // Transitions of the specification's state table
  wire was_synced = was == SYNC_TENTATIVE || was == SYNC_STABLE;
  wire to_listen = was == SYNC_DISABLED ||
      was_restart || was_refused || (was_check && was_synced) ||
      (was == SYNC_CS_WAIT && was_cycle);
  wire to_sent = was == SYNC_LISTEN && was_cs_en && was_cycle;
  wire to_wait = was == SYNC_CS_SENT && was_cycle;
  wire to_acked = was_cs_en && was_coldstart && was != SYNC_ACKED && was != SYNC_STABLE &&
      was != SYNC_DISABLED;
  wire to_tentative = (was_acknowledge && (was == SYNC_LISTEN || was == SYNC_CS_WAIT)) ||
      (was_acknowledge_sent && was == SYNC_ACKED);
  wire to_stable = (was_integrate &&
      (was == SYNC_LISTEN || was == SYNC_CS_SENT || was == SYNC_CS_WAIT)) ||
      (was_check && was == SYNC_TENTATIVE);

  reg listed;
  always @(*) begin
    case (state)
      SYNC_DISABLED: listed = !was_en;
      SYNC_LISTEN: listed = was_en && to_listen;
      SYNC_CS_SENT: listed = was_en && to_sent;
      SYNC_CS_WAIT: listed = was_en && to_wait;
      SYNC_ACKED: listed = was_en && to_acked;
      SYNC_TENTATIVE: listed = was_en && to_tentative;
      SYNC_STABLE: listed = was_en && to_stable;
      default: listed = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (checked) begin
      assert (state <= SYNC_STABLE);
      assert (state == was || listed);
      if (!was_en) begin
        assert (state == SYNC_DISABLED);
      end
    end
  end

  // Reach every state
  always @(posedge clk) begin
    if (checked) begin
      cover (state == SYNC_CS_WAIT);
      cover (state == SYNC_ACKED);
      cover (state == SYNC_TENTATIVE && was == SYNC_ACKED);
      cover (state == SYNC_STABLE && was == SYNC_TENTATIVE);
      cover (state == SYNC_LISTEN && was == SYNC_STABLE);
    end
  end

endmodule
