// Host port bridge: AXI4-Stream frames from the host become receive beats
// of port 10, each frame led by a header beat with the egress mask and the
// directed flag from tuser, and transmit beats of egress port 10 become
// AXI4-Stream frames with the ingress port, reason and PCF receive time in
// tuser. The synchronization unit's frames join the receive side whole, at
// frame boundaries and ahead of the host. A host frame that stalls for more
// than 64 cycles while one waits, or that a frame of the unit has waited
// for 224 cycles, is cut as aborted. Each direction has
// a two-entry output buffer, so every ready depends only on flops and a
// stalled host holds back egress port 10 alone.
module als_host (
    clk,
    rst_n,
    sys_ready,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tvalid,
    s_axis_tlast,
    s_axis_tuser,
    s_axis_tready,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tvalid,
    m_axis_tlast,
    m_axis_tuser,
    m_axis_tready,
    rx_queue_valid,
    rx_queue_ready,
    rx_queue_data,
    tx_queue_valid,
    tx_queue_ready,
    tx_queue_data,
    cfg_pcf_to_host,
    pcf_frame_valid,
    pcf_frame_ready,
    pcf_frame_data,
    host_pcf_push_valid,
    host_pcf_push_time,
    host_pcf_room
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_sync.vh"

  input wire clk;
  input wire rst_n;
  input wire sys_ready;
  input wire [HOST_DATA_W-1:0] s_axis_tdata;
  input wire [HOST_KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tvalid;
  input wire s_axis_tlast;
  input wire [HOST_TUSER_IN_W-1:0] s_axis_tuser;
  output wire s_axis_tready;
  output wire [HOST_DATA_W-1:0] m_axis_tdata;
  output wire [HOST_KEEP_W-1:0] m_axis_tkeep;
  output wire m_axis_tvalid;
  output wire m_axis_tlast;
  output wire [HOST_TUSER_OUT_W-1:0] m_axis_tuser;
  input wire m_axis_tready;
  output wire rx_queue_valid;
  input wire rx_queue_ready;
  output wire [RXB_W-1:0] rx_queue_data;
  input wire tx_queue_valid;
  output wire tx_queue_ready;
  input wire [TXB_W-1:0] tx_queue_data;
  input wire cfg_pcf_to_host;
  input wire pcf_frame_valid;
  output wire pcf_frame_ready;
  input wire [RXB_W-1:0] pcf_frame_data;
  input wire host_pcf_push_valid;
  input wire [TIME_W-1:0] host_pcf_push_time;
  output reg host_pcf_room;

  localparam LENGTH_COUNT_W = LEN_W + 1;
  localparam HOST_MIN_FRAME = OFS_ETYPE + 2;
  localparam GAP_LIMIT = 64;
  localparam GAP_W = 7;
  // Longest wait of a unit frame behind a host frame: the 192 data beats of
  // the longest frame at one a cycle, and some cycles in which the ingress
  // takes no beat. The unit's relay lead counts on it.
  localparam WAIT_LIMIT = SYNC_HOST_WAIT_CYCLES;
  localparam WAIT_W = 8;
  localparam TX_ENTRY_W = HOST_DATA_W + HOST_KEEP_W + 1 + HOST_TUSER_OUT_W;

  reg host_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_enable <= 1'b0;
    end else begin
      host_enable <= sys_ready;
    end
  end

  // Host to switch
  reg rx_sync_frame;
  reg rx_in_frame;
  reg rx_dropping;
  reg [GAP_W-1:0] rx_gap;
  reg [WAIT_W-1:0] rx_wait;
  reg rx_keep_error;
  reg [LENGTH_COUNT_W-1:0] rx_length;
  reg [1:0] rx_count;
  reg rx_write_pointer;
  reg rx_read_pointer;
  reg [RXB_W-1:0] rx_buffer[0:1];

  wire rx_space = (rx_count != 2'd2);
  wire rx_sync_boundary = !rx_in_frame && !rx_sync_frame;
  wire rx_boundary = rx_sync_boundary && !rx_dropping;

  // A frame of the synchronization unit starts at a boundary ahead of the
  // host and then holds the buffer until its last beat. The tail of a cut
  // or giant host frame is discarded between the unit's frames and never
  // holds one back.
  assign pcf_frame_ready = host_enable && rx_space && (rx_sync_frame || rx_sync_boundary);
  wire rx_sync_push = pcf_frame_valid && pcf_frame_ready;
  wire rx_sync_last = pcf_frame_data[RXB_EOF_BIT] && !pcf_frame_data[RXB_HDR_BIT];

  // Host frame cut, once the host has stalled mid-frame for more than
  // GAP_LIMIT cycles in a row while a frame of the unit waits, or once a
  // frame of the unit has waited WAIT_LIMIT cycles for it. The beat offered
  // in the cycle of a wait cut is not taken.
  wire rx_gap_full = (rx_gap == GAP_LIMIT[GAP_W-1:0]);
  wire rx_wait_full = (rx_wait == WAIT_LIMIT[WAIT_W-1:0]);
  wire rx_wait_cut = rx_in_frame && pcf_frame_valid && rx_wait_full;
  wire rx_cut = host_enable && rx_in_frame && pcf_frame_valid && rx_space &&
      ((!s_axis_tvalid && rx_gap_full) || rx_wait_full);

  wire rx_header_push = host_enable && s_axis_tvalid && rx_boundary && !pcf_frame_valid && rx_space;
  assign s_axis_tready = host_enable && !rx_sync_frame && !rx_wait_cut &&
      (rx_dropping || (rx_in_frame && rx_space));
  wire rx_fire = s_axis_tvalid && s_axis_tready;
  wire rx_data_push = rx_fire && rx_in_frame;
  wire rx_push = rx_header_push || rx_data_push || rx_sync_push || rx_cut;
  wire rx_pop = rx_queue_valid && rx_queue_ready;

  // Beat byte count; the keep must be packed from byte 0, and full before the last beat
  reg [3:0] rx_beat_bytes;
  reg rx_keep_packed;

  always @(*) begin
    rx_keep_packed = 1'b1;
    case (s_axis_tkeep)
      8'h01: rx_beat_bytes = 4'd1;
      8'h03: rx_beat_bytes = 4'd2;
      8'h07: rx_beat_bytes = 4'd3;
      8'h0F: rx_beat_bytes = 4'd4;
      8'h1F: rx_beat_bytes = 4'd5;
      8'h3F: rx_beat_bytes = 4'd6;
      8'h7F: rx_beat_bytes = 4'd7;
      8'hFF: rx_beat_bytes = 4'd8;
      default: begin
        rx_beat_bytes  = 4'd8;
        rx_keep_packed = 1'b0;
      end
    endcase
  end

  wire rx_keep_bad = !rx_keep_packed || (!s_axis_tlast && (s_axis_tkeep != 8'hFF));
  wire [LENGTH_COUNT_W-1:0] rx_length_next = rx_length + {{(LENGTH_COUNT_W - 4) {1'b0}}, rx_beat_bytes};
  wire rx_giant = (rx_length_next > MAX_FRAME_STORED);
  wire rx_end = s_axis_tlast || rx_giant;
  reg [RXB_ERR_W-1:0] rx_error;

  always @(*) begin
    if (rx_keep_error || rx_keep_bad) begin
      rx_error = RXERR_SYMBOL;
    end else if (rx_giant) begin
      rx_error = RXERR_GIANT;
    end else if (rx_length_next < HOST_MIN_FRAME) begin
      rx_error = RXERR_RUNT;
    end else begin
      rx_error = RXERR_NONE;
    end
  end

  reg [RXB_W-1:0] rx_beat;

  always @(*) begin
    rx_beat = {RXB_W{1'b0}};
    if (rx_sync_push) begin
      rx_beat = pcf_frame_data;
    end else if (rx_cut) begin
      rx_beat[RXB_EOF_BIT] = 1'b1;
      rx_beat[RXB_ERR_LSB+:RXB_ERR_W] = RXERR_ABORT;
    end else if (rx_header_push) begin
      rx_beat[RXB_HDR_BIT] = 1'b1;
      rx_beat[RXB_DATA_LSB+HRX_MASK_LSB+:PORT_MASK_W] = s_axis_tuser[PORT_MASK_W-1:0];
      rx_beat[RXB_DATA_LSB+HRX_DIRECTED_BIT] = s_axis_tuser[HRX_DIRECTED_BIT];
    end else begin
      rx_beat[RXB_DATA_LSB+:RXB_DATA_W] = s_axis_tdata;
      rx_beat[RXB_NB_LSB+:RXB_NB_W] = rx_beat_bytes[RXB_NB_W-1:0];
      rx_beat[RXB_EOF_BIT] = rx_end;
      if (rx_end) begin
        rx_beat[RXB_ERR_LSB+:RXB_ERR_W] = rx_error;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_sync_frame    <= 1'b0;
      rx_in_frame      <= 1'b0;
      rx_dropping      <= 1'b0;
      rx_gap           <= {GAP_W{1'b0}};
      rx_wait          <= {WAIT_W{1'b0}};
      rx_keep_error    <= 1'b0;
      rx_length        <= {LENGTH_COUNT_W{1'b0}};
      rx_count         <= 2'd0;
      rx_write_pointer <= 1'b0;
      rx_read_pointer  <= 1'b0;
    end else begin
      if (rx_sync_push) begin
        rx_sync_frame <= !rx_sync_last;
      end
      if (rx_header_push) begin
        rx_in_frame   <= 1'b1;
        rx_keep_error <= 1'b0;
        rx_length     <= {LENGTH_COUNT_W{1'b0}};
      end else if (rx_data_push) begin
        rx_length     <= rx_length_next;
        rx_keep_error <= rx_keep_error | rx_keep_bad;
        if (rx_end) begin
          rx_in_frame <= 1'b0;
          rx_dropping <= !s_axis_tlast;
        end
      end else if (rx_cut) begin
        rx_in_frame <= 1'b0;
        rx_dropping <= 1'b1;
      end else if (rx_fire && rx_dropping && s_axis_tlast) begin
        rx_dropping <= 1'b0;
      end

      if (!rx_in_frame || s_axis_tvalid || !pcf_frame_valid) begin
        rx_gap <= {GAP_W{1'b0}};
      end else if (!rx_gap_full) begin
        rx_gap <= rx_gap + 1'b1;
      end
      if (!rx_in_frame || !pcf_frame_valid) begin
        rx_wait <= {WAIT_W{1'b0}};
      end else if (!rx_wait_full) begin
        rx_wait <= rx_wait + 1'b1;
      end

      if (rx_push) begin
        rx_write_pointer <= ~rx_write_pointer;
      end
      if (rx_pop) begin
        rx_read_pointer <= ~rx_read_pointer;
      end
      if (rx_push && !rx_pop) begin
        rx_count <= rx_count + 2'd1;
      end else if (rx_pop && !rx_push) begin
        rx_count <= rx_count - 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rx_push) begin
      rx_buffer[rx_write_pointer] <= rx_beat;
    end
  end

  assign rx_queue_valid = (rx_count != 2'd0);
  assign rx_queue_data  = rx_buffer[rx_read_pointer];

  // PCF receive times, one per admitted host PCF copy, in queue order.
  // The FIFO sits in a RAM wrapper of 128 entries, which maps to one
  // register-file macro no larger than a 16-entry flop array, so the room
  // signal never limits the PCF queue below its reset limit of 16 cells.
  localparam TIME_DEPTH = 128;
  localparam TIME_ADDRESS_W = 7;
  localparam TIME_COUNT_W = TIME_ADDRESS_W + 1;
  localparam TIME_ROOM = 4;
  localparam integer TIME_ROOM_LIMIT_NUM = TIME_DEPTH - TIME_ROOM;
  localparam [TIME_COUNT_W-1:0] TIME_ROOM_LIMIT = TIME_ROOM_LIMIT_NUM[TIME_COUNT_W-1:0];

  reg [TIME_COUNT_W-1:0] time_ram_count;
  reg [TIME_ADDRESS_W-1:0] time_write_pointer;
  reg [TIME_ADDRESS_W-1:0] time_read_pointer;
  reg time_read_pending;
  reg time_head_valid;
  reg [TIME_W-1:0] time_head;
  wire [TIME_W-1:0] time_read_data;
  wire time_pop;
  wire time_head_pop = time_pop && time_head_valid;
  wire [TIME_COUNT_W-1:0] time_count = time_ram_count + {{TIME_ADDRESS_W{1'b0}}, time_head_valid} +
      {{TIME_ADDRESS_W{1'b0}}, time_read_pending};
  wire time_push = host_pcf_push_valid && (time_count != TIME_DEPTH[TIME_COUNT_W-1:0]);
  wire time_read_issue = (time_ram_count != {TIME_COUNT_W{1'b0}}) && !time_read_pending &&
      (!time_head_valid || time_head_pop);
  wire [TIME_COUNT_W-1:0] time_count_next = time_count + {{TIME_ADDRESS_W{1'b0}}, time_push} -
      {{TIME_ADDRESS_W{1'b0}}, time_head_pop};

  als_ram_1r1w #(
      .DEPTH (TIME_DEPTH),
      .WIDTH (TIME_W),
      .ADDR_W(TIME_ADDRESS_W)
  ) u_time_ram (
      .clk    (clk),
      .rd_en  (time_read_issue),
      .rd_addr(time_read_pointer),
      .rd_data(time_read_data),
      .wr_en  (time_push),
      .wr_addr(time_write_pointer),
      .wr_data(host_pcf_push_time)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_ram_count     <= {TIME_COUNT_W{1'b0}};
      time_write_pointer <= {TIME_ADDRESS_W{1'b0}};
      time_read_pointer  <= {TIME_ADDRESS_W{1'b0}};
      time_read_pending  <= 1'b0;
      time_head_valid    <= 1'b0;
      host_pcf_room      <= 1'b0;
    end else begin
      if (time_push) begin
        time_write_pointer <= time_write_pointer + 1'b1;
      end
      if (time_read_issue) begin
        time_read_pointer <= time_read_pointer + 1'b1;
      end
      if (time_push && !time_read_issue) begin
        time_ram_count <= time_ram_count + 1'b1;
      end else if (time_read_issue && !time_push) begin
        time_ram_count <= time_ram_count - 1'b1;
      end
      time_read_pending <= time_read_issue;
      if (time_read_pending) begin
        time_head_valid <= 1'b1;
      end else if (time_head_pop) begin
        time_head_valid <= 1'b0;
      end
      host_pcf_room <= (time_count_next <= TIME_ROOM_LIMIT);
    end
  end

  always @(posedge clk) begin
    if (time_read_pending) begin
      time_head <= time_read_data;
    end
  end

  // Switch to host
  reg tx_discard;
  reg [PORT_W-1:0] tx_port;
  reg [TXH_REASON_W-1:0] tx_reason;
  reg [TIME_W-1:0] tx_time;
  reg [1:0] tx_count;
  reg tx_write_pointer;
  reg tx_read_pointer;
  reg [TX_ENTRY_W-1:0] tx_buffer[0:1];

  assign tx_queue_ready = host_enable && (tx_count != 2'd2);
  wire tx_fire = tx_queue_valid && tx_queue_ready;
  wire tx_header = tx_queue_data[TXB_HDR_BIT];
  wire tx_end = tx_queue_data[TXB_EOF_BIT];
  wire [RXB_NB_W-1:0] tx_bytes = tx_queue_data[TXB_NB_LSB+:TXB_NB_W];
  wire [TXH_REASON_W-1:0] tx_header_reason = tx_queue_data[TXB_DATA_LSB+TXH_REASON_LSB+:TXH_REASON_W];
  wire tx_push = tx_fire && !tx_header && !tx_discard;
  wire tx_pop = m_axis_tvalid && m_axis_tready;
  wire [HOST_KEEP_W-1:0] tx_keep = (tx_end && (tx_bytes != 3'd0)) ?
      ~({HOST_KEEP_W{1'b1}} << tx_bytes) : {HOST_KEEP_W{1'b1}};
  wire tx_header_pcf = (tx_header_reason == HOST_REASON_PCF);
  wire [HOST_TUSER_OUT_W-1:0] tx_user = {
    tx_time, {(HTU_TIME_LSB - PORT_W - TXH_REASON_W) {1'b0}}, tx_reason, tx_port
  };

  // Every PCF copy takes its time, also one discarded here, to keep the order
  assign time_pop = tx_fire && tx_header && tx_header_pcf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_discard <= 1'b0;
      tx_port    <= {PORT_W{1'b0}};
      tx_reason  <= {TXH_REASON_W{1'b0}};
      tx_time    <= {TIME_W{1'b0}};
      tx_count   <= 2'd0;
      tx_write_pointer  <= 1'b0;
      tx_read_pointer  <= 1'b0;
    end else begin
      if (tx_fire && tx_header) begin
        tx_port <= tx_queue_data[TXB_DATA_LSB+TXH_SRC_PORT_LSB+:PORT_W];
        tx_reason <= tx_header_reason;
        tx_time <= (tx_header_pcf && time_head_valid) ? time_head : {TIME_W{1'b0}};
        tx_discard <= tx_header_pcf && !cfg_pcf_to_host;
      end else if (tx_fire && tx_end) begin
        tx_discard <= 1'b0;
      end

      if (tx_push) begin
        tx_write_pointer <= ~tx_write_pointer;
      end
      if (tx_pop) begin
        tx_read_pointer <= ~tx_read_pointer;
      end
      if (tx_push && !tx_pop) begin
        tx_count <= tx_count + 2'd1;
      end else if (tx_pop && !tx_push) begin
        tx_count <= tx_count - 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (tx_push) begin
      tx_buffer[tx_write_pointer] <= {
        tx_user, tx_end, tx_keep, tx_queue_data[TXB_DATA_LSB+:TXB_DATA_W]
      };
    end
  end

  assign m_axis_tvalid = (tx_count != 2'd0);
  assign {m_axis_tuser, m_axis_tlast, m_axis_tkeep, m_axis_tdata} = tx_buffer[tx_read_pointer];

endmodule
