// Port FIFO handshakes, pointer steps and the reset handshake
`include "als_checker_arm.svh"

module als_afifo_checker #(
    parameter WIDTH  = 72,
    parameter ADDR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_pair_rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic             wr_flush,
    input logic [ ADDR_W:0] wr_pointer,
    input logic [ ADDR_W:0] wr_pointer_gray,
    input logic [ ADDR_W:0] wr_used,
    input logic [      1:0] wr_phase,
    input logic [      1:0] wr_peer_phase,
    input logic             wr_clear,
    input logic             rd_clk,
    input logic             rd_pair_rst_n,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_flush,
    input logic [ ADDR_W:0] rd_pointer,
    input logic [ ADDR_W:0] rd_pointer_gray,
    input logic [      1:0] rd_phase,
    input logic [      1:0] rd_peer_phase,
    input logic             rd_clear,
    input logic             rd_storage_empty,
    input logic             rd_load
);

  `ALS_ARM(wr_clk, wr_pair_rst_n)
  `ALS_ARM(rd_clk, rd_pair_rst_n)

  localparam int DEPTH = 1 << ADDR_W;

  function automatic logic [1:0] next_phase(input logic [1:0] phase);
    case (phase)
      2'b00:   return 2'b01;
      2'b01:   return 2'b11;
      2'b11:   return 2'b10;
      default: return 2'b00;
    endcase
  endfunction

  function automatic logic peer_isolated(input logic [1:0] phase);
    return (phase == 2'b01) || (phase == 2'b11);
  endfunction

  // Write side
  wr_flush_blocks :
  assert property (@(posedge wr_clk) disable iff (!wr_pair_rst_n || !armed_wr_pair_rst_n) wr_flush |-> !wr_ready);
  wr_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_pair_rst_n || !armed_wr_pair_rst_n)
    wr_phase == 2'b00 |-> wr_used <= DEPTH);
  wr_phase_step :
  assert property (@(posedge wr_clk) disable iff (!wr_pair_rst_n || !armed_wr_pair_rst_n) wr_phase != $past(
      wr_phase
  ) |-> wr_phase == next_phase(
      $past(wr_phase)
  ));
  wr_pointer_step :
  assert property (@(posedge wr_clk) disable iff (!wr_pair_rst_n || !armed_wr_pair_rst_n) wr_pointer == $past(
      wr_pointer
  ) || wr_pointer == $past(
      wr_pointer
  ) + 1'b1 || $past(
      wr_clear
  ));
  wr_clear_isolated :
  assert property (@(posedge wr_clk) disable iff (!wr_pair_rst_n || !armed_wr_pair_rst_n) wr_clear |-> peer_isolated(
      wr_peer_phase
  ));
  wr_pointer_held :
  assert property (@(posedge wr_clk) disable iff (!wr_pair_rst_n || !armed_wr_pair_rst_n)
    wr_phase != 2'b00 && !wr_clear |=> $stable(
      wr_pointer_gray
  ));
  wr_gray_code :
  assert property (@(posedge wr_clk) disable iff (!wr_pair_rst_n || !armed_wr_pair_rst_n)
    wr_pointer_gray == (wr_pointer ^ (wr_pointer >> 1)));

  // Read side
  rd_flush_blocks :
  assert property (@(posedge rd_clk) disable iff (!rd_pair_rst_n || !armed_rd_pair_rst_n) rd_flush |-> !rd_valid);
  rd_valid_held :
  assert property (@(posedge rd_clk) disable iff (!rd_pair_rst_n || !armed_rd_pair_rst_n)
    rd_valid && !rd_ready |=> (rd_valid && $stable(
      rd_data
  )) || rd_flush);
  rd_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_pair_rst_n || !armed_rd_pair_rst_n) rd_load |-> !rd_storage_empty);
  rd_phase_step :
  assert property (@(posedge rd_clk) disable iff (!rd_pair_rst_n || !armed_rd_pair_rst_n) rd_phase != $past(
      rd_phase
  ) |-> rd_phase == next_phase(
      $past(rd_phase)
  ));
  rd_pointer_step :
  assert property (@(posedge rd_clk) disable iff (!rd_pair_rst_n || !armed_rd_pair_rst_n) rd_pointer == $past(
      rd_pointer
  ) || rd_pointer == $past(
      rd_pointer
  ) + 1'b1 || $past(
      rd_clear
  ));
  rd_clear_isolated :
  assert property (@(posedge rd_clk) disable iff (!rd_pair_rst_n || !armed_rd_pair_rst_n) rd_clear |-> peer_isolated(
      rd_peer_phase
  ));
  rd_pointer_held :
  assert property (@(posedge rd_clk) disable iff (!rd_pair_rst_n || !armed_rd_pair_rst_n)
    rd_phase != 2'b00 && !rd_clear |=> $stable(
      rd_pointer_gray
  ));

endmodule

bind als_afifo als_afifo_checker #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_afifo_checker (
    .wr_clk          (wr_clk),
    .wr_pair_rst_n   (wr_pair_rst_n),
    .wr_valid        (wr_valid),
    .wr_ready        (wr_ready),
    .wr_flush        (wr_flush),
    .wr_pointer      (wr_pointer),
    .wr_pointer_gray (wr_pointer_gray),
    .wr_used         (wr_used),
    .wr_phase        (wr_phase),
    .wr_peer_phase   (wr_peer_phase),
    .wr_clear        (wr_clear),
    .rd_clk          (rd_clk),
    .rd_pair_rst_n   (rd_pair_rst_n),
    .rd_valid        (rd_valid),
    .rd_ready        (rd_ready),
    .rd_data         (rd_data),
    .rd_flush        (rd_flush),
    .rd_pointer      (rd_pointer),
    .rd_pointer_gray (rd_pointer_gray),
    .rd_phase        (rd_phase),
    .rd_peer_phase   (rd_peer_phase),
    .rd_clear        (rd_clear),
    .rd_storage_empty(rd_storage_empty),
    .rd_load         (rd_load)
);
