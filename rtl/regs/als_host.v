// Host port bridge: AXI4-Stream frames from the host become receive beats
// of port 10, each frame led by a header beat with the egress mask and the
// directed flag from tuser, and transmit beats of egress port 10 become
// AXI4-Stream frames with the ingress port and reason in tuser. Each
// direction has a two-entry output buffer, so every ready depends only on
// flops and a stalled host holds back egress port 10 alone.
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
    rxq_valid,
    rxq_ready,
    rxq_data,
    txq_valid,
    txq_ready,
    txq_data,
    cfg_pcf_to_host
);

  `include "als_params.vh"
  `include "als_frame.vh"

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
  output wire rxq_valid;
  input wire rxq_ready;
  output wire [RXB_W-1:0] rxq_data;
  input wire txq_valid;
  output wire txq_ready;
  input wire [TXB_W-1:0] txq_data;
  input wire cfg_pcf_to_host;

  localparam LEN_CNT_W = LEN_W + 1;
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
  reg rx_in_frame;
  reg rx_dropping;
  reg rx_keep_error;
  reg [LEN_CNT_W-1:0] rx_length;
  reg [1:0] rx_count;
  reg rx_wr_ptr;
  reg rx_rd_ptr;
  reg [RXB_W-1:0] rx_buffer[0:1];

  wire rx_space = (rx_count != 2'd2);
  wire rx_header_push = host_enable && s_axis_tvalid && !rx_in_frame && !rx_dropping && rx_space;
  assign s_axis_tready = host_enable && (rx_dropping || (rx_in_frame && rx_space));
  wire rx_fire = s_axis_tvalid && s_axis_tready;
  wire rx_data_push = rx_fire && rx_in_frame;
  wire rx_push = rx_header_push || rx_data_push;
  wire rx_pop = rxq_valid && rxq_ready;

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
  wire [LEN_CNT_W-1:0] rx_length_next = rx_length + {{(LEN_CNT_W - 4) {1'b0}}, rx_beat_bytes};
  wire rx_giant = (rx_length_next > MAX_FRAME_STORED);
  wire rx_end = s_axis_tlast || rx_giant;
  reg [RXB_ERR_W-1:0] rx_error;

  always @(*) begin
    if (rx_keep_error || rx_keep_bad) begin
      rx_error = RXERR_SYMBOL;
    end else if (rx_giant) begin
      rx_error = RXERR_GIANT;
    end else if (rx_length_next < MIN_FRAME_STORED) begin
      rx_error = RXERR_RUNT;
    end else begin
      rx_error = RXERR_NONE;
    end
  end

  reg [RXB_W-1:0] rx_beat;

  always @(*) begin
    rx_beat = {RXB_W{1'b0}};
    if (rx_header_push) begin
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
      rx_in_frame   <= 1'b0;
      rx_dropping   <= 1'b0;
      rx_keep_error <= 1'b0;
      rx_length     <= {LEN_CNT_W{1'b0}};
      rx_count      <= 2'd0;
      rx_wr_ptr     <= 1'b0;
      rx_rd_ptr     <= 1'b0;
    end else begin
      if (rx_header_push) begin
        rx_in_frame   <= 1'b1;
        rx_keep_error <= 1'b0;
        rx_length     <= {LEN_CNT_W{1'b0}};
      end else if (rx_data_push) begin
        rx_length     <= rx_length_next;
        rx_keep_error <= rx_keep_error | rx_keep_bad;
        if (rx_end) begin
          rx_in_frame <= 1'b0;
          rx_dropping <= !s_axis_tlast;
        end
      end else if (rx_fire && rx_dropping && s_axis_tlast) begin
        rx_dropping <= 1'b0;
      end

      if (rx_push) begin
        rx_wr_ptr <= ~rx_wr_ptr;
      end
      if (rx_pop) begin
        rx_rd_ptr <= ~rx_rd_ptr;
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
      rx_buffer[rx_wr_ptr] <= rx_beat;
    end
  end

  assign rxq_valid = (rx_count != 2'd0);
  assign rxq_data  = rx_buffer[rx_rd_ptr];

  // Switch to host
  reg tx_discard;
  reg [PORT_W-1:0] tx_port;
  reg [TXH_REASON_W-1:0] tx_reason;
  reg [1:0] tx_count;
  reg tx_wr_ptr;
  reg tx_rd_ptr;
  reg [TX_ENTRY_W-1:0] tx_buffer[0:1];

  assign txq_ready = host_enable && (tx_count != 2'd2);
  wire tx_fire = txq_valid && txq_ready;
  wire tx_header = txq_data[TXB_HDR_BIT];
  wire tx_eof = txq_data[TXB_EOF_BIT];
  wire [RXB_NB_W-1:0] tx_nb = txq_data[TXB_NB_LSB+:TXB_NB_W];
  wire [TXH_REASON_W-1:0] tx_header_reason = txq_data[TXB_DATA_LSB+TXH_REASON_LSB+:TXH_REASON_W];
  wire tx_push = tx_fire && !tx_header && !tx_discard;
  wire tx_pop = m_axis_tvalid && m_axis_tready;
  wire [HOST_KEEP_W-1:0] tx_keep = (tx_eof && (tx_nb != 3'd0)) ?
      ~({HOST_KEEP_W{1'b1}} << tx_nb) : {HOST_KEEP_W{1'b1}};
  wire [HOST_TUSER_OUT_W-1:0] tx_user = {
    {(HOST_TUSER_OUT_W - PORT_W - TXH_REASON_W) {1'b0}}, tx_reason, tx_port
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_discard <= 1'b0;
      tx_port    <= {PORT_W{1'b0}};
      tx_reason  <= {TXH_REASON_W{1'b0}};
      tx_count   <= 2'd0;
      tx_wr_ptr  <= 1'b0;
      tx_rd_ptr  <= 1'b0;
    end else begin
      if (tx_fire && tx_header) begin
        tx_port <= txq_data[TXB_DATA_LSB+TXH_SRC_PORT_LSB+:PORT_W];
        tx_reason <= tx_header_reason;
        tx_discard <= (tx_header_reason == HOST_REASON_PCF) && !cfg_pcf_to_host;
      end else if (tx_fire && tx_eof) begin
        tx_discard <= 1'b0;
      end

      if (tx_push) begin
        tx_wr_ptr <= ~tx_wr_ptr;
      end
      if (tx_pop) begin
        tx_rd_ptr <= ~tx_rd_ptr;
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
      tx_buffer[tx_wr_ptr] <= {tx_user, tx_eof, tx_keep, txq_data[TXB_DATA_LSB+:TXB_DATA_W]};
    end
  end

  assign m_axis_tvalid = (tx_count != 2'd0);
  assign {m_axis_tuser, m_axis_tlast, m_axis_tkeep, m_axis_tdata} = tx_buffer[tx_rd_ptr];

endmodule
