// Reference accounting of the commit stage: the references a frame hands
// to egress (pops and launch requests) and returns (releases) never exceed
// the count written, and leaked_frames counts frames still holding some
module als_fwd_checker (
    input logic clk,
    input logic rst_n,
    input logic reference_valid,
    input logic reference_ready,
    input logic [32:0] reference_data,
    input logic rel_valid,
    input logic rel_ready,
    input logic [14:0] rel_data,
    input logic launch_request_valid,
    input logic launch_request_ready,
    input logic [76:0] launch_request_data,
    input logic queue_pop_valid,
    input logic [5:0] queue_pop_index,
    input logic [44*32-1:0] queue_head
);

  int outstanding[int];
  int leaked_frames;

  function automatic void take(int head, int count);
    a_ref_known :
    assert (outstanding.exists(head))
    else $error("reference of frame %0d used before its count was written", head);
    if (!outstanding.exists(head)) return;
    outstanding[head] -= count;
    a_ref_nonneg :
    assert (outstanding[head] >= 0)
    else $error("frame %0d: more references used than counted", head);
    if (outstanding[head] == 0) outstanding.delete(head);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding.delete();
    end else begin
      if (reference_valid && reference_ready && reference_data[32:29] != 0) begin
        a_ref_fresh :
        assert (!outstanding.exists(reference_data[10:0]))
        else $error("frame %0d counted twice", reference_data[10:0]);
        outstanding[reference_data[10:0]] = reference_data[32:29];
      end
      if (queue_pop_valid) take(queue_head[queue_pop_index*32+:11], 1);
      if (launch_request_valid && launch_request_ready) take(launch_request_data[14:4], 1);
      if (rel_valid && rel_ready) take(rel_data[10:0], rel_data[14:11]);
    end
    leaked_frames = outstanding.num();
  end

endmodule

bind als_fwd als_fwd_checker u_fwd_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .reference_valid  (reference_valid),
    .reference_ready  (reference_ready),
    .reference_data   (reference_data),
    .rel_valid  (rel_valid),
    .rel_ready  (rel_ready),
    .rel_data   (rel_data),
    .launch_request_valid  (launch_request_valid),
    .launch_request_ready  (launch_request_ready),
    .launch_request_data   (launch_request_data),
    .queue_pop_valid(queue_pop_valid),
    .queue_pop_index(queue_pop_index),
    .queue_head     (queue_head)
);
