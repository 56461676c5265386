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
    input logic        take_frame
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

endmodule

bind als_sync_ctrl als_sync_ctrl_checker u_als_sync_ctrl_checker (.*);
