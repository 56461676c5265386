// Stage 3 of the commit stage: the reference counts, returned references
// and finished events wait here in FIFOs for the buffer manager and
// egress, and refused copies wait in small counts for the counter stream.
module als_rfilt_out (
    clk,
    rst_n,
    ref_push_s3,
    ref_fields_s3,
    grant_s3,
    alloc_pending_s3,
    high_s3,
    rel_push_s3,
    rel_head_s3,
    rel_pending_s3,
    event_queue_push_s3,
    launch_s3,
    launch_request_s3,
    refused_s3,
    queue_type_s3,
    verdict_valid_s3,
    verdict_s3,
    overdue_valid_s3,
    overdue_s3,
    reference_valid,
    reference_ready,
    reference_data,
    rel_valid,
    rel_ready,
    rel_data,
    launch_request_valid,
    launch_request_ready,
    launch_request_data,
    event_done_valid,
    event_done_port,
    enqueue_go_valid,
    enqueue_go_high,
    counter_event_valid,
    counter_event_data,
    counter_event_lost,
    ref_count,
    ref_taken,
    rel_count,
    rel_taken,
    event_queue_count
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_fwd_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire ref_push_s3;
  input wire [REF_COUNT_LSB-1:0] ref_fields_s3;
  input wire [PORT_MASK_W-1:0] grant_s3;
  input wire [PORT_MASK_W-1:0] alloc_pending_s3;
  input wire high_s3;
  input wire rel_push_s3;
  input wire [CELL_W-1:0] rel_head_s3;
  input wire [PORT_MASK_W-1:0] rel_pending_s3;
  input wire event_queue_push_s3;
  input wire launch_s3;
  input wire [TTQ_W-1:0] launch_request_s3;
  input wire [PORT_MASK_W-1:0] refused_s3;
  input wire [QTYPE_W-1:0] queue_type_s3;
  input wire verdict_valid_s3;
  input wire [CEV_W-1:0] verdict_s3;
  input wire overdue_valid_s3;
  input wire [CEV_W-1:0] overdue_s3;
  output wire reference_valid;
  input wire reference_ready;
  output wire [REF_W-1:0] reference_data;
  output wire rel_valid;
  input wire rel_ready;
  output wire [REL_W-1:0] rel_data;
  output wire launch_request_valid;
  input wire launch_request_ready;
  output wire [TTQ_W-1:0] launch_request_data;
  output wire event_done_valid;
  output wire [PORT_W-1:0] event_done_port;
  output wire enqueue_go_valid;
  output wire enqueue_go_high;
  output wire [1:0] counter_event_valid;
  output wire [2*CEV_W-1:0] counter_event_data;
  output wire [CEV_LOST_W-1:0] counter_event_lost;
  output wire [RF_FIFO_COUNT_W-1:0] ref_count;
  output wire ref_taken;
  output wire [RF_FIFO_COUNT_W-1:0] rel_count;
  output wire rel_taken;
  output wire [RF_FIFO_COUNT_W-1:0] event_queue_count;

  `include "als_popcount.vh"

  // reference count: admitted entries plus held ports
  wire [REF_COUNT_W-1:0] ref_total = popcount11(grant_s3) + popcount11(alloc_pending_s3);
  wire has_entries = grant_s3 != {PORT_MASK_W{1'b0}};

  // reference counts, with the command class and whether it has entries
  wire ref_head_valid;
  wire [REF_W+1:0] ref_head;

  als_fwd_fifo #(
      .WIDTH  (REF_W + 2),
      .DEPTH  (RF_REF_DEPTH),
      .COUNT_W(RF_FIFO_COUNT_W)
  ) u_ref_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ref_push_s3),
      .push_data ({high_s3, has_entries, ref_total, ref_fields_s3}),
      .pop       (reference_ready),
      .head_valid(ref_head_valid),
      .head_data (ref_head),
      .count     (ref_count)
  );

  assign reference_valid = ref_head_valid;
  assign reference_data = ref_head[REF_W-1:0];
  assign ref_taken = ref_head_valid & reference_ready;
  assign enqueue_go_valid = ref_taken & ref_head[REF_W];
  assign enqueue_go_high = ref_head[REF_W+1];

  // returned references
  wire [REL_W-1:0] rel_word;
  assign rel_word[REL_HEAD_LSB+:CELL_W] = rel_head_s3;
  assign rel_word[REL_COUNT_LSB+:REF_COUNT_W] = {
    {(REF_COUNT_W - 4) {1'b0}}, popcount11(rel_pending_s3)
  };

  als_fwd_fifo #(
      .WIDTH  (REL_W),
      .DEPTH  (RF_REL_DEPTH),
      .COUNT_W(RF_FIFO_COUNT_W)
  ) u_rel_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rel_push_s3),
      .push_data (rel_word),
      .pop       (rel_ready),
      .head_valid(rel_valid),
      .head_data (rel_data),
      .count     (rel_count)
  );

  assign rel_taken = rel_valid & rel_ready;

  // references in the FIFO after this cycle, all written before this event
  wire [RF_FIFO_COUNT_W-1:0] refs_ahead = ref_count - {{(RF_FIFO_COUNT_W - 1) {1'b0}}, ref_taken};

  als_rfilt_event_queue u_event_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .push                (event_queue_push_s3),
      .push_launch         (launch_s3),
      .push_request        (launch_request_s3),
      .refs_ahead          (refs_ahead),
      .ref_taken           (ref_taken),
      .launch_request_valid(launch_request_valid),
      .launch_request_ready(launch_request_ready),
      .launch_request_data (launch_request_data),
      .event_done_valid    (event_done_valid),
      .event_done_port     (event_done_port),
      .count               (event_queue_count)
  );

  // counter streams
  wire queue_full_valid;
  wire [CEV_W-1:0] queue_full_event;

  als_rfilt_queue_full u_queue_full (
      .clk        (clk),
      .rst_n      (rst_n),
      .add_mask   (refused_s3),
      .add_qtype  (queue_type_s3),
      .take       (!overdue_valid_s3),
      .event_valid(queue_full_valid),
      .event_data (queue_full_event),
      .lost_count (counter_event_lost)
  );

  assign counter_event_valid = {overdue_valid_s3 | queue_full_valid, verdict_valid_s3};
  assign counter_event_data  = {overdue_valid_s3 ? overdue_s3 : queue_full_event, verdict_s3};

endmodule
