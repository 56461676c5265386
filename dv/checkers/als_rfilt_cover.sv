// Cover points of the redundancy filter's sequence window at the wrap
`include "als_checker_arm.svh"

module als_rfilt_cover (
    clk,
    rst_n,
    valid_s1,
    op_s1,
    word_s1,
    request_s1,
    verdict_valid_s1,
    verdict_code_s1,
    accept_s1
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_fwd_tables.vh"

  input logic clk;
  input logic rst_n;
  input logic valid_s1;
  input logic [RF_OP_W-1:0] op_s1;
  input logic [FS_W-1:0] word_s1;
  input logic [CMQ_W-1:0] request_s1;
  input logic verdict_valid_s1;
  input logic [CEV_CODE_W-1:0] verdict_code_s1;
  input logic accept_s1;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  wire commit = valid_s1 && op_s1 == RF_OP_COMMIT && request_s1[CMQ_RTAG_BIT];
  wire [SEQ_W-1:0] last = word_s1[FS_SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] number = request_s1[CMQ_SEQ_LSB+:SEQ_W];
  wire synced = word_s1[FS_SYNC_BIT];

  // A copy ahead of the last accepted number across 65,535 to 0 is accepted,
  // and a copy behind it across the wrap (the previous clone after the
  // current original) is stale
  cover_filter_accept_across_wrap : cover property (commit && synced && accept_s1 && number < last);
  cover_corner_clone_after_original_across_wrap :
  cover property (commit && synced && verdict_valid_s1 && verdict_code_s1 == CEV_FLOW_STALE &&
      number > last);

endmodule

bind als_rfilt_judge als_rfilt_cover u_als_rfilt_cover (.*);
