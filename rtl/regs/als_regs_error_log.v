// Error log: a 32-entry FIFO of time, code, port and flow. The two error
// streams wait in small FIFOs and the late-launch pulses in pending bits,
// and one of them is written per cycle with the cluster time of that
// cycle. An entry that finds the log or its own FIFO full is counted lost.
module als_regs_error_log (
    clk,
    rst_n,
    enable,
    error_event_valid,
    error_event_data,
    tx_late_pulse,
    corr_refused_valid,
    corr_refused_source,
    time_ns,
    pop,
    overflow_clear,
    head_valid,
    head_time,
    head_info,
    entry_count,
    overflow_count,
    write_pulse,
    overflow_pulse
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire [EEV_STREAMS-1:0] error_event_valid;
  input wire [EEV_STREAMS*EEV_W-1:0] error_event_data;
  input wire [NET_PORTS-1:0] tx_late_pulse;
  input wire corr_refused_valid;
  input wire corr_refused_source;
  input wire [FULL_NS_W-1:0] time_ns;
  input wire pop;
  input wire overflow_clear;
  output reg head_valid;
  output reg [FULL_NS_W-1:0] head_time;
  output reg [EEV_W-1:0] head_info;
  output wire [ELOG_COUNT_W-1:0] entry_count;
  output reg [31:0] overflow_count;
  output reg write_pulse;
  output reg overflow_pulse;

  localparam ENTRY_W = FULL_NS_W + EEV_W;
  localparam SOURCES = EEV_STREAMS + 2;
  localparam SOURCE_W = 3;
  localparam integer LATE_NUM = EEV_STREAMS;
  localparam integer REFUSED_NUM = EEV_STREAMS + 1;
  localparam [SOURCE_W-1:0] LATE_SOURCE = LATE_NUM[SOURCE_W-1:0];
  localparam [SOURCE_W-1:0] REFUSED_SOURCE = REFUSED_NUM[SOURCE_W-1:0];

  integer i;
  genvar s;

  // Error stream FIFOs
  wire [EEV_STREAMS-1:0] stream_valid;
  wire [EEV_STREAMS*EEV_W-1:0] stream_data;
  wire [EEV_STREAMS-1:0] stream_full;
  wire [EEV_STREAMS-1:0] stream_pop;
  wire [EEV_STREAMS-1:0] stream_lost;

  generate
    for (s = 0; s < EEV_STREAMS; s = s + 1) begin : g_stream
      als_regs_event_fifo #(
          .DEPTH(ELOG_EVENT_DEPTH),
          .POINTER_W(2),
          .WIDTH(EEV_W)
      ) u_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (enable & error_event_valid[s]),
          .push_data (error_event_data[s*EEV_W+:EEV_W]),
          .pop       (stream_pop[s]),
          .head_valid(stream_valid[s]),
          .head_data (stream_data[s*EEV_W+:EEV_W]),
          .full      (stream_full[s])
      );
      assign stream_lost[s] = enable & error_event_valid[s] & stream_full[s];
    end
  endgenerate

  // Late launch pending bits, lowest port first
  reg [NET_PORTS-1:0] late_pending;
  reg [PORT_W-1:0] late_port;
  reg late_found;
  wire late_take;
  wire [NET_PORTS-1:0] late_clear = {{(NET_PORTS - 1) {1'b0}}, late_take} << late_port;
  wire [NET_PORTS-1:0] late_lost = {NET_PORTS{enable}} & tx_late_pulse & late_pending & ~late_clear;

  always @(*) begin
    late_found = 1'b0;
    late_port  = {PORT_W{1'b0}};
    for (i = NET_PORTS - 1; i >= 0; i = i - 1) begin
      if (late_pending[i]) begin
        late_found = 1'b1;
        late_port  = i[PORT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_pending <= {NET_PORTS{1'b0}};
    end else begin
      late_pending <= (late_pending & ~late_clear) | ({NET_PORTS{enable}} & tx_late_pulse);
    end
  end

  // Refused offset steps; a second refusal before the first is logged is lost
  reg  refused_pending;
  reg  refused_source;
  wire refused_take;
  wire refused_lost = enable & corr_refused_valid & refused_pending & ~refused_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_pending <= 1'b0;
      refused_source  <= 1'b0;
    end else if (enable && corr_refused_valid && (!refused_pending || refused_take)) begin
      refused_pending <= 1'b1;
      refused_source  <= corr_refused_source;
    end else if (refused_take) begin
      refused_pending <= 1'b0;
    end
  end

  // Round robin over the error streams, the late launches and the refusals
  reg [SOURCE_W-1:0] source_pointer;
  reg [SOURCE_W-1:0] source_pick;
  reg [SOURCE_W:0] source_index;
  reg source_found;
  wire [SOURCES-1:0] source_valid = {refused_pending, late_found, stream_valid};

  reg source_hit;
  integer j;

  always @(*) begin
    source_found = 1'b0;
    source_pick  = {SOURCE_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      source_index = {1'b0, source_pointer} + i[SOURCE_W:0];
      if (source_index >= SOURCES) begin
        source_index = source_index - SOURCES[SOURCE_W:0];
      end
      source_hit = 1'b0;
      for (j = 0; j < SOURCES; j = j + 1) begin
        if (source_index == j[SOURCE_W:0]) begin
          source_hit = source_valid[j];
        end
      end
      if (!source_found && source_hit) begin
        source_found = 1'b1;
        source_pick  = source_index[SOURCE_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_pointer <= {SOURCE_W{1'b0}};
    end else if (source_found) begin
      source_pointer <= (source_pick == SOURCES - 1) ? {SOURCE_W{1'b0}} : source_pick + 1'b1;
    end
  end

  generate
    for (s = 0; s < EEV_STREAMS; s = s + 1) begin : g_pop
      assign stream_pop[s] = source_found && (source_pick == s);
    end
  endgenerate
  assign late_take = source_found && (source_pick == LATE_SOURCE);
  assign refused_take = source_found && (source_pick == REFUSED_SOURCE);

  reg [EEV_W-1:0] new_info;
  always @(*) begin
    new_info = {EEV_W{1'b0}};
    if (source_pick == LATE_SOURCE) begin
      new_info[EEV_CODE_LSB+:EEV_CODE_W] = EEV_LATE_LAUNCH;
      new_info[EEV_PORT_LSB+:PORT_W] = late_port;
    end else if (source_pick == REFUSED_SOURCE) begin
      new_info[EEV_CODE_LSB+:EEV_CODE_W] = EEV_CORR_REFUSED;
      new_info[EEV_PORT_LSB+:PORT_W] = {{(PORT_W - 1) {1'b0}}, refused_source};
    end else begin
      for (i = 0; i < EEV_STREAMS; i = i + 1) begin
        if (source_pick == i[SOURCE_W-1:0]) begin
          new_info = stream_data[i*EEV_W+:EEV_W];
        end
      end
    end
  end

  // Log RAM with a show-ahead head register
  reg [ELOG_ADDR_W:0] ram_count;
  reg [ELOG_ADDR_W-1:0] write_pointer;
  reg [ELOG_ADDR_W-1:0] read_pointer;
  reg rd_pending;
  wire [ENTRY_W-1:0] rd_entry;
  wire head_pop = pop & head_valid;
  wire log_full = (entry_count == ELOG_DEPTH);
  wire log_write = source_found & ~log_full;
  wire log_drop = source_found & log_full;
  wire rd_issue = (ram_count != 0) && !rd_pending && (!head_valid || head_pop);

  assign entry_count = ram_count + head_valid + rd_pending;

  als_ram_1r1w #(
      .DEPTH (ELOG_RAM_DEPTH),
      .WIDTH (ENTRY_W),
      .ADDR_W(ELOG_ADDR_W + 1)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_issue),
      .rd_addr({1'b0, read_pointer}),
      .rd_data(rd_entry),
      .wr_en  (log_write),
      .wr_addr({1'b0, write_pointer}),
      .wr_data({time_ns, new_info})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count     <= {(ELOG_ADDR_W + 1) {1'b0}};
      write_pointer <= {ELOG_ADDR_W{1'b0}};
      read_pointer  <= {ELOG_ADDR_W{1'b0}};
      rd_pending    <= 1'b0;
      head_valid    <= 1'b0;
    end else begin
      if (log_write) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (rd_issue) begin
        read_pointer <= read_pointer + 1'b1;
      end
      if (log_write && !rd_issue) begin
        ram_count <= ram_count + 1'b1;
      end else if (rd_issue && !log_write) begin
        ram_count <= ram_count - 1'b1;
      end
      rd_pending <= rd_issue;
      if (rd_pending) begin
        head_valid <= 1'b1;
      end else if (head_pop) begin
        head_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_pending) begin
      head_time <= rd_entry[EEV_W+:FULL_NS_W];
      head_info <= rd_entry[EEV_W-1:0];
    end
  end

  // Overflow count and interrupt pulses; the losses of a cycle are added
  // in the next one to keep the round robin out of the adder path
  reg  [ 3:0] lost_sum;
  reg  [ 3:0] lost_total;
  wire [32:0] overflow_next = {1'b0, overflow_count} + {29'd0, lost_total};

  always @(*) begin
    lost_sum = {3'd0, log_drop} + {3'd0, refused_lost};
    for (i = 0; i < EEV_STREAMS; i = i + 1) begin
      lost_sum = lost_sum + {3'd0, stream_lost[i]};
    end
    for (i = 0; i < NET_PORTS; i = i + 1) begin
      lost_sum = lost_sum + {3'd0, late_lost[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_count <= 32'd0;
      lost_total     <= 4'd0;
      write_pulse    <= 1'b0;
      overflow_pulse <= 1'b0;
    end else begin
      lost_total     <= lost_sum;
      write_pulse    <= log_write;
      overflow_pulse <= (lost_sum != 4'd0);
      if (overflow_clear) begin
        overflow_count <= 32'd0;
      end else if (overflow_next[32]) begin
        overflow_count <= 32'hFFFFFFFF;
      end else begin
        overflow_count <= overflow_next[31:0];
      end
    end
  end

endmodule
