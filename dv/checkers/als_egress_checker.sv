// Egress assertions
module als_egress_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         ttq_valid,
    input logic         ttq_ready,
    input logic [ 76:0] ttq_data,
    input logic [ 43:0] q_nonempty,
    input logic         q_pop_valid,
    input logic [  5:0] q_pop_queue,
    input logic         eg_rel_valid,
    input logic         eg_rel_ready,
    input logic [ 14:0] eg_rel_data,
    input logic [ 10:0] txq_valid,
    input logic [ 10:0] txq_ready,
    input logic [758:0] txq_data,
    input logic [ 10:0] txq_flush,
    input logic [ 10:0] rd_req,
    input logic [ 10:0] rd_gnt
);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) q_pop_valid |-> q_nonempty[q_pop_queue]);

  a_ttq_port :
  assert property (@(posedge clk) disable iff (!rst_n) ttq_valid |-> ttq_data[3:0] < 4'd11);

  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      eg_rel_valid && !eg_rel_ready |=> eg_rel_valid && $stable(
      eg_rel_data
  ));

  a_rel_count :
  assert property (@(posedge clk) disable iff (!rst_n) eg_rel_valid |-> eg_rel_data[14:11] == 4'd1);

  genvar p;
  generate
    for (p = 0; p < 11; p++) begin : g_port
      a_txq_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          txq_valid[p] && !txq_ready[p] && !txq_flush[p] ##1 !txq_flush[p]
          |-> txq_valid[p] && $stable(
          txq_data[p*69+:69]
      ));
      a_txq_flush :
      assert property (@(posedge clk) disable iff (!rst_n) txq_flush[p] |-> !txq_valid[p]);
      a_rd_hold :
      assert property (@(posedge clk) disable iff (!rst_n) rd_req[p] && !rd_gnt[p] |=> rd_req[p]);
    end
  endgenerate

endmodule

bind als_egress als_egress_checker u_als_egress_checker (.*);
