// Cover points of the cell allocator: best effort refused by a full
// buffer while the TT reserve still admits TT cells
`include "als_checker_arm.svh"

module als_bm_alloc_cover (
    clk,
    rst_n,
    operation_valid,
    operation_class_select,
    operation_denied,
    quota_ok,
    tt_reserve_left,
    step_class_go,
    charge_go
);

  `include "als_params.vh"

  input logic clk;
  input logic rst_n;
  input logic operation_valid;
  input logic [3:0] operation_class_select;
  input logic operation_denied;
  input logic quota_ok;
  input logic tt_reserve_left;
  input logic step_class_go;
  input logic charge_go;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // Best effort refused within its quota, so by the shared cells, with
  // room left in the TT reserve
  wire be_refused = operation_valid && operation_denied && operation_class_select[CLASS_BE] &&
      quota_ok && tt_reserve_left;
  wire be_taken = operation_valid && (step_class_go || charge_go) && operation_class_select[CLASS_BE];
  wire tt_taken = operation_valid && (step_class_go || charge_go) && operation_class_select[CLASS_TT];

  // Set from a refusal until best effort gets a cell again
  logic be_full;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_full <= 1'b0;
    end else if (be_refused) begin
      be_full <= 1'b1;
    end else if (be_taken) begin
      be_full <= 1'b0;
    end
  end

  cover_corner_buffer_full_of_best_effort : cover property (be_refused);
  cover_corner_tt_reserve_taken_while_best_effort_full : cover property (be_full && tt_taken);

endmodule

bind als_bm_alloc als_bm_alloc_cover u_als_bm_alloc_cover (.*);
