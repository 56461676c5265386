// Formal harness of the counter engine: the bound of a counter read
module als_regs_counters_formal (
    clk,
    counter_event_valid,
    counter_event_data,
    tx_late_pulse,
    tx_abort_pulse,
    rx_drop_pulse,
    command_valid,
    command_write,
    command_number,
    command_wdata
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  input wire clk;
  input wire [CEV_STREAMS-1:0] counter_event_valid;
  input wire [CEV_STREAMS*CEV_W-1:0] counter_event_data;
  input wire [NET_PORTS-1:0] tx_late_pulse;
  input wire [NET_PORTS-1:0] tx_abort_pulse;
  input wire [NET_PORTS-1:0] rx_drop_pulse;
  input wire command_valid;
  input wire command_write;
  input wire [TBL_ADDR_W-1:0] command_number;
  input wire [TBL_DATA_W-1:0] command_wdata;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire command_done;
  wire [TBL_STATUS_W-1:0] command_status;
  wire [TBL_DATA_W-1:0] command_rdata;
  wire clear_done;
  wire [5:0] lost_count;

  als_regs_counters u_counters (
      .clk                (clk),
      .rst_n              (rst_n),
      .counter_event_valid(counter_event_valid),
      .counter_event_data (counter_event_data),
      .tx_late_pulse      (tx_late_pulse),
      .tx_abort_pulse     (tx_abort_pulse),
      .rx_drop_pulse      (rx_drop_pulse),
      .command_valid      (command_valid),
      .command_write      (command_write),
      .command_number     (command_number),
      .command_wdata      (command_wdata),
      .command_done       (command_done),
      .command_status     (command_status),
      .command_rdata      (command_rdata),
      .clear_done         (clear_done),
      .lost_count         (lost_count)
  );

  // Cycles since the running command started, as the register block's
  // checker counts them
  reg busy;
  reg busy_write;
  reg [4:0] cycles;
  reg valid_before;
  reg write_before;
  reg [TBL_ADDR_W-1:0] number_before;

  always @(posedge clk) begin
    valid_before  <= command_valid;
    write_before  <= command_write;
    number_before <= command_number;
    if (!rst_n) begin
      busy   <= 1'b0;
      cycles <= 5'd0;
    end else if (command_valid) begin
      busy       <= 1'b1;
      busy_write <= command_write;
      cycles     <= 5'd1;
    end else if (command_done) begin
      busy   <= 1'b0;
      cycles <= 5'd0;
    end else if (busy && cycles != 5'd31) begin
      cycles <= cycles + 5'd1;
    end
  end

  // Table unit: one command at a time as a one-cycle pulse, only once the
  // banks are clear. The number is written before GO and the kind by GO
  // itself, and both hold until the command ends.
  always @(*) begin
    if (rst_n) begin
      assume (!command_valid || (!busy && clear_done && !valid_before &&
                                 command_number == number_before));
      if (busy) begin
        assume (command_number == number_before && command_write == write_before);
      end
    end
  end

  // Every read ends, whatever the event load, in time for TBL_STATUS.BUSY
  // to fall within CNT_READ_BOUND cycles of the GO edge. The command starts
  // one cycle after that edge and BUSY falls one cycle after command_done.
  always @(posedge clk) begin
    if (rst_n && busy && !busy_write) begin
      assert (cycles < CNT_READ_BOUND);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (busy && !busy_write && command_done && command_status == TBL_OK && cycles >= 5'd10);
      cover (busy && busy_write && command_done);
    end
  end

endmodule
