// Synchronization control side assertions
`include "als_checker_arm.svh"

module als_sync_ctrl_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_cm,
    input logic [31:0] cfg_icycle_len,
    input logic [39:0] cfg_tb_rate,
    input logic [63:0] tb_cluster,
    input logic [63:0] tb_cycle_start,
    input logic        tb_cycle_pulse,
    input logic        sync_corr_valid,
    input logic        sync_load_valid,
    input logic [39:0] sync_rate_adj,
    input logic        own_valid,
    input logic        own_ready,
    input logic [ 3:0] own_type,
    input logic [31:0] own_icycle,
    input logic [15:0] own_membership,
    input logic [63:0] own_reference_local,
    input logic [ 2:0] state,
    input logic        pcf_win_valid,
    input logic [63:0] pcf_win_start,
    input logic [63:0] pcf_win_end,
    input logic        close_take,
    input logic        take_frame,
    input logic        close_now,
    input logic        check_valid,
    input logic        line_change_s1,
    input logic        line_change_s3
);

  `ALS_ARM(clk, rst_n)

  // Regular steps since the last cycle start
  logic regular_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) regular_seen <= 1'b0;
    else if (tb_cycle_pulse) regular_seen <= 1'b0;
    else if (sync_corr_valid) regular_seen <= 1'b1;
  end
  wire regular_step = sync_corr_valid;

  // Position in the integration cycle, in ns
  wire [47:0] position = tb_cluster[63:16] - tb_cycle_start[63:16];
  wire [47:0] quarter = {16'd0, cfg_icycle_len} >> 2;

  // at most one regular correction per integration cycle
  a_one_step_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) regular_step |-> !regular_seen);

  // steps are requested in the first quarter of the cycle
  a_step_in_first_quarter :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) regular_step |-> position < quarter);

  // a load and a step never go out together
  a_load_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !(sync_load_valid && sync_corr_valid));

  // rate adjustment inside plus or minus TB_RATE >> 12
  wire signed [40:0] rate_limit = {13'd0, cfg_tb_rate[39:12]};
  a_rate_clipped :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      $signed(sync_rate_adj) <= rate_limit && $signed(sync_rate_adj) >= -rate_limit);

  // own frame held until taken
  a_own_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) own_valid && !own_ready |=> own_valid &&
      $stable(own_type) && $stable(own_icycle) && $stable(own_membership) && $stable(own_reference_local));

  // state is one of the encoded states
  a_state_encoded :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) state <= 3'd6);

  // the median adds its sum over the take cycle and the next, so its
  // arrays must not change then and no second take may follow at once
  a_median_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      close_take |-> !take_frame ##1 !take_frame && !close_take);

  // a published dispatch window opens before it closes
  a_window_ordered :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      pcf_win_valid |-> $signed(pcf_win_end - pcf_win_start) > 0);

  // Tentative entries and line moves since the last close
  localparam logic [2:0] TENTATIVE = 3'd5;
  logic [2:0] state_before;
  logic tentative_fresh;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_before    <= 3'd0;
      tentative_fresh <= 1'b0;
    end else begin
      state_before <= state;
      if (close_now) tentative_fresh <= 1'b0;
      if (state == TENTATIVE && (state_before != TENTATIVE || line_change_s1 || line_change_s3))
        tentative_fresh <= 1'b1;
    end
  end

  // the close of the cycle in which the switch turned tentative, or moved
  // to another line, counts no cycle: the first check comes a cycle later
  a_tentative_first_close_unchecked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      close_now && tentative_fresh |-> !check_valid);

endmodule

bind als_sync_ctrl als_sync_ctrl_checker u_als_sync_ctrl_checker (.*);

// Median and state machine properties of the formal proofs in dv/formal,
// written again for simulation
module als_sync_median_checker #(
    parameter int VALUE_W = 32
) (
    input logic               clk,
    input logic               rst_n,
    input logic               median_clear,
    input logic               median_insert,
    input logic [VALUE_W-1:0] median_value,
    input logic               median_take,
    input logic               median_valid,
    input logic [VALUE_W-1:0] median_result,
    input logic [        4:0] median_count
);

  `ALS_ARM(clk, rst_n)

  // Values since the last clear, and a copy of them at each take for the
  // result two cycles later
  longint values[$];
  longint taken_values[2][$];
  logic [1:0] taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      values.delete();
      taken <= 2'b00;
    end else begin
      taken <= {taken[0], median_take};
      taken_values[1] = taken_values[0];
      if (median_take) taken_values[0] = values;
      if (median_clear) values.delete();
      if (median_insert) values.push_back(longint'($signed(median_value)));
    end
  end

  // At least f+1 values lie at or below the result and f+1 at or above it
  function automatic logic between(input longint result);
    int k = taken_values[1].size();
    int f = k <= 2 ? 0 : k <= 4 ? 1 : 2;
    int below = 0;
    int above = 0;
    foreach (taken_values[1][i]) begin
      if (taken_values[1][i] <= result) below++;
      if (taken_values[1][i] >= result) above++;
    end
    return k == 0 || (below > f && above > f);
  endfunction

  wire median_between = between(longint'($signed(median_result)));
  wire [4:0] expected_count = taken_values[1].size() > 16 ? 5'd16 : 5'(taken_values[1].size());

  a_median_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) median_valid == taken[1]);
  a_median_between :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      median_valid |-> median_between && median_count == expected_count);

endmodule

bind als_sync_median als_sync_median_checker #(
    .VALUE_W(VALUE_W)
) u_als_sync_median_checker (
    .*
);

module als_sync_fsm_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_en,
    input logic       cfg_cs_en,
    input logic       cfg_restart_pulse,
    input logic       tb_cycle_pulse,
    input logic       event_coldstart,
    input logic       event_acknowledge,
    input logic       event_integrate,
    input logic       event_acknowledge_sent,
    input logic       event_load_refused,
    input logic       check_valid,
    input logic [2:0] state
);

  `ALS_ARM(clk, rst_n)

  localparam logic [2:0] DISABLED = 3'd0;
  localparam logic [2:0] LISTEN = 3'd1;
  localparam logic [2:0] CS_SENT = 3'd2;
  localparam logic [2:0] CS_WAIT = 3'd3;
  localparam logic [2:0] ACKED = 3'd4;
  localparam logic [2:0] TENTATIVE = 3'd5;
  localparam logic [2:0] STABLE = 3'd6;

  // Previous state and events
  logic checked;
  logic [2:0] was;
  logic was_en, was_cs_en, was_restart, was_cycle, was_coldstart, was_acknowledge;
  logic was_integrate, was_acknowledge_sent, was_refused, was_check;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked <= 1'b0;
    end else begin
      checked <= 1'b1;
    end
  end

  always @(posedge clk) begin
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
  wire was_synced = was == TENTATIVE || was == STABLE;
  wire to_listen = was == DISABLED || was_restart || was_refused || (was_check && was_synced) ||
      (was == CS_WAIT && was_cycle);
  wire to_sent = was == LISTEN && was_cs_en && was_cycle;
  wire to_wait = was == CS_SENT && was_cycle;
  wire to_acked = was_cs_en && was_coldstart && was != ACKED && was != STABLE && was != DISABLED;
  wire to_tentative = (was_acknowledge && (was == LISTEN || was == CS_WAIT)) ||
      (was_acknowledge_sent && was == ACKED);
  wire to_stable = (was_integrate && (was == LISTEN || was == CS_SENT || was == CS_WAIT)) ||
      (was_check && was == TENTATIVE);

  logic listed;
  always_comb begin
    case (state)
      DISABLED: listed = !was_en;
      LISTEN: listed = was_en && to_listen;
      CS_SENT: listed = was_en && to_sent;
      CS_WAIT: listed = was_en && to_wait;
      ACKED: listed = was_en && to_acked;
      TENTATIVE: listed = was_en && to_tentative;
      STABLE: listed = was_en && to_stable;
      default: listed = 1'b0;
    endcase
  end

  a_fsm_listed_transition :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || !checked)
      state == was || listed);
  a_fsm_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || !checked)
      !was_en |-> state == DISABLED);

  // Each event of the control side comes only in the states that give it a
  // meaning; the proof of the state machine assumes these
  a_fsm_coldstart_states :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) event_coldstart |->
      cfg_cs_en && (state == LISTEN || state == CS_SENT || state == CS_WAIT || state == TENTATIVE));
  a_fsm_acknowledge_states :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) event_acknowledge |->
      state == LISTEN || state == CS_WAIT || state == TENTATIVE);
  a_fsm_integrate_states :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) event_integrate |->
      state == LISTEN || state == CS_SENT || state == CS_WAIT);
  a_fsm_acknowledge_sent_state :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) event_acknowledge_sent |->
      state == ACKED);

endmodule

bind als_sync_fsm als_sync_fsm_checker u_als_sync_fsm_checker (.*);
