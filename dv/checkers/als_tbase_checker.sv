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
    input logic        tb_sample_toggle,
    input logic [63:0] tb_sample_local,
    input logic [63:0] tb_sample_offset_next,
    input logic [63:0] tb_sample_offset_eff,
    input logic        sync_load_valid
);

  `ALS_ARM(clk, rst_n)

  // a time line load of the synchronization unit may set any cycle number
  // and offset; it reaches the outputs within eight cycles
  logic [7:0] load_recent;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) load_recent <= '0;
    else load_recent <= {load_recent[6:0], sync_load_valid};
  wire loading = sync_load_valid || |load_recent;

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
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || loading) tb_cycle_pulse |-> tb_cycle_num == $past(
      tb_cycle_num
  ) + 32'd1);
  a_cycle_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || loading) !tb_cycle_pulse |-> $stable(tb_cycle_num));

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

  // the offset changes at most once in any 64 cycles, loads aside
  a_offset_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || loading) $changed(
      tb_offset
  ) |=> $stable(
      tb_offset
  ) [* 64]);

endmodule

bind als_tbase als_tbase_checker u_als_tbase_checker (.*);
