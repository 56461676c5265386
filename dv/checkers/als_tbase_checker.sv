// Time base assertions
`include "als_checker_arm.svh"

module als_tbase_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] tb_local,
    input logic [63:0] tb_offset,
    input logic [63:0] tb_cluster,
    input logic [31:0] tb_cycle_num,
    input logic        tb_cycle_pulse,
    input logic        tb_cycle_jump,
    input logic        tb_sample_toggle,
    input logic [63:0] tb_sample_local,
    input logic [63:0] tb_sample_offset_next,
    input logic [63:0] tb_sample_offset_eff,
    input logic        sync_load_valid,
    input logic [63:0] tb_cycle_start,
    input logic [63:0] tb_cluster_ns,
    input logic        derive_trigger,
    input logic        derive_freeze,
    input logic        derive_grid_moves,
    input logic        derive_go,
    input logic [47:0] derive_time,
    input logic [31:0] derive_length,
    input logic [31:0] derive_remainder,
    input logic [31:0] load_cycle,
    input logic [47:0] load_start,
    input logic [ 3:0] load_hold,
    input logic [63:0] tb_grid_offset,
    input logic [31:0] tb_grid_length,
    input logic        cycle_load
);

  `ALS_ARM(clk, rst_n)

  // a time line load of the synchronization unit may set any cycle number
  // and offset; it reaches the outputs within eight cycles
  logic [7:0] load_recent;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) load_recent <= '0;
    else load_recent <= {load_recent[6:0], sync_load_valid};
  wire loading = sync_load_valid || |load_recent;

  // a derived cycle may move the number by any amount, with one pulse
  logic [1:0] derive_recent;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) derive_recent <= '0;
    else derive_recent <= {derive_recent[0], derive_go};
  wire derive_landed = derive_go || |derive_recent;

  // cycles since the last trigger of a derivation still running
  logic [7:0] derive_age;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) derive_age <= '0;
    else if (derive_trigger || !derive_freeze) derive_age <= '0;
    else if (derive_age != 8'hff) derive_age <= derive_age + 8'd1;

  // local time never steps back
  a_local_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) (tb_local - $past(
      tb_local
  )) < 64'h0000_0100_0000_0000);

  // published local, offset and cluster time belong to one cycle
  a_cluster_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tb_cluster == tb_local + tb_offset);

  // one cycle number per pulse
  a_cycle_step :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || loading || derive_landed) tb_cycle_pulse |-> tb_cycle_num == $past(
      tb_cycle_num
  ) + 32'd1);
  a_cycle_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || loading) !tb_cycle_pulse |-> $stable(
      tb_cycle_num
  ));

  // The derived cycle lands 47 cycles after its trigger at the latest,
  // which leaves the hold and one crossing inside the 64-cycle bound
  a_derive_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) derive_age <= 8'd46);

  // the derived start is the largest multiple of the length not after the snapshot
  a_derive_result :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) derive_go |->
      load_start + {16'd0, derive_remainder} == derive_time && derive_remainder < derive_length &&
      load_start % {16'd0, derive_length} == 48'd0 &&
      32'(load_start / {16'd0, derive_length}) == load_cycle);

  // outside loads and derivations the cycle start is never ahead of cluster time
  a_start_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || loading || derive_freeze ||
      load_hold != 4'd0) tb_cycle_start[63:16] <= tb_cluster_ns[47:0]);

  // a jump is a cycle start, and no crossing moves the number by one
  a_jump_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tb_cycle_jump |-> tb_cycle_pulse);
  a_jump_from_load :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tb_cycle_jump |-> loading || derive_landed);

  // a sample changes only with its toggle
  a_sample_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !$changed(
      tb_sample_toggle
  ) |-> $stable(
      tb_sample_local
  ) && $stable(
      tb_sample_offset_next
  ) && $stable(
      tb_sample_offset_eff
  ));

  // the grid's offset is tb_offset unless a load or a derivation that can
  // move the grid is under way
  a_grid_offset_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      (!derive_freeze || !derive_grid_moves) && load_hold == 4'd0 &&
      $past((!derive_freeze || !derive_grid_moves) && load_hold == 4'd0) |->
      tb_grid_offset == tb_offset);

  // during such a derivation the grid moves only with the cycle registers
  a_grid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      derive_freeze && derive_grid_moves && $past(derive_freeze && derive_grid_moves) &&
      !$past(cycle_load) |->
      $stable(tb_grid_offset) && $stable(tb_grid_length) && $stable(tb_cycle_start) &&
      $stable(tb_cycle_num));

  // the offset changes at most once in any 64 cycles, loads aside
  a_offset_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || loading) $changed(
      tb_offset
  ) |=> $stable(
      tb_offset
  ) [* 64]);

endmodule

bind als_tbase als_tbase_checker u_als_tbase_checker (.*);
