// Alshain-TTS top level: ten network ports, the host port, the register
// block and the core units on one 360 MHz clock.
module als_top (
    input wire clk,
    input wire rst_n,

    input  wire       gmii0_rx_clk,
    input  wire       gmii0_rx_rst_n,
    input  wire [7:0] gmii0_rxd,
    input  wire       gmii0_rx_dv,
    input  wire       gmii0_rx_er,
    input  wire       gmii0_tx_clk,
    input  wire       gmii0_tx_rst_n,
    output wire [7:0] gmii0_txd,
    output wire       gmii0_tx_en,
    output wire       gmii0_tx_er,

    input  wire       gmii1_rx_clk,
    input  wire       gmii1_rx_rst_n,
    input  wire [7:0] gmii1_rxd,
    input  wire       gmii1_rx_dv,
    input  wire       gmii1_rx_er,
    input  wire       gmii1_tx_clk,
    input  wire       gmii1_tx_rst_n,
    output wire [7:0] gmii1_txd,
    output wire       gmii1_tx_en,
    output wire       gmii1_tx_er,

    input  wire       gmii2_rx_clk,
    input  wire       gmii2_rx_rst_n,
    input  wire [7:0] gmii2_rxd,
    input  wire       gmii2_rx_dv,
    input  wire       gmii2_rx_er,
    input  wire       gmii2_tx_clk,
    input  wire       gmii2_tx_rst_n,
    output wire [7:0] gmii2_txd,
    output wire       gmii2_tx_en,
    output wire       gmii2_tx_er,

    input  wire       gmii3_rx_clk,
    input  wire       gmii3_rx_rst_n,
    input  wire [7:0] gmii3_rxd,
    input  wire       gmii3_rx_dv,
    input  wire       gmii3_rx_er,
    input  wire       gmii3_tx_clk,
    input  wire       gmii3_tx_rst_n,
    output wire [7:0] gmii3_txd,
    output wire       gmii3_tx_en,
    output wire       gmii3_tx_er,

    input  wire       gmii4_rx_clk,
    input  wire       gmii4_rx_rst_n,
    input  wire [7:0] gmii4_rxd,
    input  wire       gmii4_rx_dv,
    input  wire       gmii4_rx_er,
    input  wire       gmii4_tx_clk,
    input  wire       gmii4_tx_rst_n,
    output wire [7:0] gmii4_txd,
    output wire       gmii4_tx_en,
    output wire       gmii4_tx_er,

    input  wire       gmii5_rx_clk,
    input  wire       gmii5_rx_rst_n,
    input  wire [7:0] gmii5_rxd,
    input  wire       gmii5_rx_dv,
    input  wire       gmii5_rx_er,
    input  wire       gmii5_tx_clk,
    input  wire       gmii5_tx_rst_n,
    output wire [7:0] gmii5_txd,
    output wire       gmii5_tx_en,
    output wire       gmii5_tx_er,

    input  wire       gmii6_rx_clk,
    input  wire       gmii6_rx_rst_n,
    input  wire [7:0] gmii6_rxd,
    input  wire       gmii6_rx_dv,
    input  wire       gmii6_rx_er,
    input  wire       gmii6_tx_clk,
    input  wire       gmii6_tx_rst_n,
    output wire [7:0] gmii6_txd,
    output wire       gmii6_tx_en,
    output wire       gmii6_tx_er,

    input  wire       gmii7_rx_clk,
    input  wire       gmii7_rx_rst_n,
    input  wire [7:0] gmii7_rxd,
    input  wire       gmii7_rx_dv,
    input  wire       gmii7_rx_er,
    input  wire       gmii7_tx_clk,
    input  wire       gmii7_tx_rst_n,
    output wire [7:0] gmii7_txd,
    output wire       gmii7_tx_en,
    output wire       gmii7_tx_er,

    input  wire        xgmii8_rx_clk,
    input  wire        xgmii8_rx_rst_n,
    input  wire [63:0] xgmii8_rxd,
    input  wire [ 7:0] xgmii8_rxc,
    input  wire        xgmii8_tx_clk,
    input  wire        xgmii8_tx_rst_n,
    output wire [63:0] xgmii8_txd,
    output wire [ 7:0] xgmii8_txc,

    input  wire        xgmii9_rx_clk,
    input  wire        xgmii9_rx_rst_n,
    input  wire [63:0] xgmii9_rxd,
    input  wire [ 7:0] xgmii9_rxc,
    input  wire        xgmii9_tx_clk,
    input  wire        xgmii9_tx_rst_n,
    output wire [63:0] xgmii9_txd,
    output wire [ 7:0] xgmii9_txc,

    input  wire [63:0] s_axis_tdata,
    input  wire [ 7:0] s_axis_tkeep,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire        s_axis_tlast,
    input  wire [11:0] s_axis_tuser,

    output wire [63:0] m_axis_tdata,
    output wire [ 7:0] m_axis_tkeep,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire        m_axis_tlast,
    output wire [79:0] m_axis_tuser,

    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire irq
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_port.vh"

  localparam CEV_STREAMS = 27;
  localparam EEV_STREAMS = 3;

  // GMII pins as vectors
  wire [7:0] gmii_rx_clk = {
    gmii7_rx_clk,
    gmii6_rx_clk,
    gmii5_rx_clk,
    gmii4_rx_clk,
    gmii3_rx_clk,
    gmii2_rx_clk,
    gmii1_rx_clk,
    gmii0_rx_clk
  };
  wire [7:0] gmii_rx_rst_n = {
    gmii7_rx_rst_n,
    gmii6_rx_rst_n,
    gmii5_rx_rst_n,
    gmii4_rx_rst_n,
    gmii3_rx_rst_n,
    gmii2_rx_rst_n,
    gmii1_rx_rst_n,
    gmii0_rx_rst_n
  };
  wire [63:0] gmii_rxd = {
    gmii7_rxd, gmii6_rxd, gmii5_rxd, gmii4_rxd, gmii3_rxd, gmii2_rxd, gmii1_rxd, gmii0_rxd
  };
  wire [7:0] gmii_rx_dv = {
    gmii7_rx_dv,
    gmii6_rx_dv,
    gmii5_rx_dv,
    gmii4_rx_dv,
    gmii3_rx_dv,
    gmii2_rx_dv,
    gmii1_rx_dv,
    gmii0_rx_dv
  };
  wire [7:0] gmii_rx_er = {
    gmii7_rx_er,
    gmii6_rx_er,
    gmii5_rx_er,
    gmii4_rx_er,
    gmii3_rx_er,
    gmii2_rx_er,
    gmii1_rx_er,
    gmii0_rx_er
  };
  wire [7:0] gmii_tx_clk = {
    gmii7_tx_clk,
    gmii6_tx_clk,
    gmii5_tx_clk,
    gmii4_tx_clk,
    gmii3_tx_clk,
    gmii2_tx_clk,
    gmii1_tx_clk,
    gmii0_tx_clk
  };
  wire [7:0] gmii_tx_rst_n = {
    gmii7_tx_rst_n,
    gmii6_tx_rst_n,
    gmii5_tx_rst_n,
    gmii4_tx_rst_n,
    gmii3_tx_rst_n,
    gmii2_tx_rst_n,
    gmii1_tx_rst_n,
    gmii0_tx_rst_n
  };
  wire [63:0] gmii_txd;
  wire [7:0] gmii_tx_en;
  wire [7:0] gmii_tx_er;
  assign gmii0_txd   = gmii_txd[0*8+:8];
  assign gmii0_tx_en = gmii_tx_en[0];
  assign gmii0_tx_er = gmii_tx_er[0];
  assign gmii1_txd   = gmii_txd[1*8+:8];
  assign gmii1_tx_en = gmii_tx_en[1];
  assign gmii1_tx_er = gmii_tx_er[1];
  assign gmii2_txd   = gmii_txd[2*8+:8];
  assign gmii2_tx_en = gmii_tx_en[2];
  assign gmii2_tx_er = gmii_tx_er[2];
  assign gmii3_txd   = gmii_txd[3*8+:8];
  assign gmii3_tx_en = gmii_tx_en[3];
  assign gmii3_tx_er = gmii_tx_er[3];
  assign gmii4_txd   = gmii_txd[4*8+:8];
  assign gmii4_tx_en = gmii_tx_en[4];
  assign gmii4_tx_er = gmii_tx_er[4];
  assign gmii5_txd   = gmii_txd[5*8+:8];
  assign gmii5_tx_en = gmii_tx_en[5];
  assign gmii5_tx_er = gmii_tx_er[5];
  assign gmii6_txd   = gmii_txd[6*8+:8];
  assign gmii6_tx_en = gmii_tx_en[6];
  assign gmii6_tx_er = gmii_tx_er[6];
  assign gmii7_txd   = gmii_txd[7*8+:8];
  assign gmii7_tx_en = gmii_tx_en[7];
  assign gmii7_tx_er = gmii_tx_er[7];

  // XGMII pins as vectors, index 0 is port 8
  wire [  1:0] xgmii_rx_clk = {xgmii9_rx_clk, xgmii8_rx_clk};
  wire [  1:0] xgmii_rx_rst_n = {xgmii9_rx_rst_n, xgmii8_rx_rst_n};
  wire [127:0] xgmii_rxd = {xgmii9_rxd, xgmii8_rxd};
  wire [ 15:0] xgmii_rxc = {xgmii9_rxc, xgmii8_rxc};
  wire [  1:0] xgmii_tx_clk = {xgmii9_tx_clk, xgmii8_tx_clk};
  wire [  1:0] xgmii_tx_rst_n = {xgmii9_tx_rst_n, xgmii8_tx_rst_n};
  wire [127:0] xgmii_txd;
  wire [ 15:0] xgmii_txc;
  assign xgmii8_txd = xgmii_txd[63:0];
  assign xgmii8_txc = xgmii_txc[7:0];
  assign xgmii9_txd = xgmii_txd[127:64];
  assign xgmii9_txc = xgmii_txc[15:8];

  // Core reset, released on a clock edge for every unit
  wire core_rst_n;
  als_rst_sync u_core_rst (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // Port FIFOs, index 10 is the host
  wire [ALL_PORTS-1:0] rx_queue_valid;
  wire [ALL_PORTS-1:0] rx_queue_ready;
  wire [ALL_PORTS*RXB_W-1:0] rx_queue_data;
  wire [ALL_PORTS-1:0] rx_queue_flush;
  wire [ALL_PORTS-1:0] tx_queue_valid;
  wire [ALL_PORTS-1:0] tx_queue_ready;
  wire [ALL_PORTS*TXB_W-1:0] tx_queue_data;
  wire [ALL_PORTS-1:0] tx_queue_flush;
  wire [ALL_PORTS-1:0] tx_lost_valid;
  wire [ALL_PORTS*TX_LOST_W-1:0] tx_lost_count;
  wire [NET_PORTS-1:0] tx_late_pulse;
  wire [NET_PORTS-1:0] tx_abort_pulse;
  wire [NET_PORTS-1:0] port_rx_drop_pulse;

  // Time base
  wire [TIME_W-1:0] tb_local;
  wire [TIME_W-1:0] tb_cluster;
  wire [TIME_W-1:0] tb_offset;
  wire [TIME_W-1:0] tb_cycle_start;
  wire [TIME_W-1:0] tb_grid_offset;
  wire [31:0] tb_grid_length;
  wire [FULL_NS_W-1:0] tb_cluster_ns;
  wire [ICYCLE_W-1:0] tb_cycle_num;
  wire tb_cycle_pulse;
  wire tb_sample_toggle;
  wire [TIME_W-1:0] tb_sample_local;
  wire [TIME_W-1:0] tb_sample_offset;
  wire [TIME_W-1:0] tb_sample_offset_next;
  wire [TIME_W-1:0] tb_sample_offset_eff;
  wire [RATE_W-1:0] tb_sample_rate;

  // Configuration
  wire sys_ready;
  wire [ALL_PORTS-1:0] cfg_port_en;
  wire [ALL_PORTS-1:0] cfg_port_es;
  wire [ALL_PORTS-1:0] cfg_port_hold;
  wire [ALL_PORTS-1:0] cfg_port_shuffle;
  wire [ALL_PORTS*PORT_MASK_W-1:0] cfg_flood_mask;
  wire [MAC_W-1:0] cfg_switch_mac;
  wire [ETYPE_W-1:0] cfg_rtag_etype;
  wire [ETYPE_W-1:0] cfg_pcf_etype;
  wire cfg_pcf_to_host;
  wire [4*CELL_COUNT_W-1:0] cfg_quota;
  wire [CELL_COUNT_W-1:0] cfg_rsv_tt;
  wire [CELL_COUNT_W-1:0] cfg_rsv_pcf;
  wire [15:0] cfg_seq_window;
  wire [7:0] cfg_seq_resync;
  wire [QPOOL_W-1:0] cfg_pool_rsv_pcf;
  wire [QPOOL_W-1:0] cfg_pool_rsv_race;
  wire [QUEUES*CELL_COUNT_W-1:0] cfg_qlim_cells;
  wire [31:0] cfg_icycle_len;
  wire [2:0] cfg_cluster_k;
  wire [RATE_W-1:0] cfg_tb_rate;
  wire cfg_tb_corr_valid;
  wire [TIME_W-1:0] cfg_tb_corr_offset;
  wire cfg_sc_switch_req;
  wire cfg_sc_tt_en;

  // Status
  wire [CELL_COUNT_W-1:0] status_free_cells;
  wire [4*CELL_COUNT_W-1:0] status_class_cells;
  wire [QPOOL_W:0] status_pool_free;
  wire schedule_bank_active;
  wire schedule_switch_pending;
  wire [ICYCLE_W-1:0] schedule_bank_switch_cycle;
  wire bufsys_init_done;
  wire cls_init_done;
  wire fwd_init_done;
  wire timing_init_done;

  // Table bus
  wire table_req_valid;
  wire [TBL_TARGET_W-1:0] table_req_target;
  wire [TBL_OP_W-1:0] table_req_op;
  wire [TBL_ADDR_W-1:0] table_req_addr;
  wire [TBL_DATA_W-1:0] table_req_wdata;
  wire table_cls_done;
  wire [TBL_STATUS_W-1:0] table_cls_status;
  wire [TBL_DATA_W-1:0] table_cls_rdata;
  wire table_fwd_done;
  wire [TBL_STATUS_W-1:0] table_fwd_status;
  wire [TBL_DATA_W-1:0] table_fwd_rdata;
  wire table_timing_done;
  wire [TBL_STATUS_W-1:0] table_timing_status;
  wire [TBL_DATA_W-1:0] table_timing_rdata;

  // Lookup
  wire [ALL_PORTS-1:0] lookup_request_valid;
  wire [ALL_PORTS-1:0] lookup_request_ready;
  wire [ALL_PORTS*LKQ_W-1:0] lookup_request_data;
  wire lookup_result_valid;
  wire [LKR_W-1:0] lookup_result_data;

  // Commit and buffer references
  wire [ALL_PORTS-1:0] commit_request_valid;
  wire [ALL_PORTS-1:0] commit_request_ready;
  wire [ALL_PORTS*CMQ_W-1:0] commit_request_data;
  wire reference_valid;
  wire reference_ready;
  wire [REF_W-1:0] reference_data;
  wire filter_release_valid;
  wire filter_release_ready;
  wire [REL_W-1:0] filter_release_data;
  wire egress_release_valid;
  wire egress_release_ready;
  wire [REL_W-1:0] egress_release_data;

  // Schedule events and launch requests
  wire schedule_event_valid;
  wire schedule_event_ready;
  wire [SEV_W-1:0] schedule_event_data;
  wire event_done_valid;
  wire [PORT_W-1:0] event_done_port;
  wire launch_request_valid;
  wire launch_request_ready;
  wire [TTQ_W-1:0] launch_request_data;

  // Queues
  wire [QUEUES-1:0] queue_nonempty;
  wire [QUEUES*QE_W-1:0] queue_head;
  wire queue_pop_valid;
  wire [QUEUE_W-1:0] queue_pop_index;

  // Buffer reads
  wire [ALL_PORTS-1:0] rd_req;
  wire [ALL_PORTS*CELL_W-1:0] rd_cell;
  wire [ALL_PORTS-1:0] rd_half;
  wire [ALL_PORTS-1:0] rd_first;
  wire [ALL_PORTS-1:0] rd_race;
  wire [ALL_PORTS-1:0] rd_gnt;
  wire rd_valid;
  wire [PORT_W-1:0] rd_port;
  wire rd_resp_half;
  wire [BUF_WORD_W-1:0] rd_data;
  wire [CELL_W-1:0] rd_next;

  // Counter and error streams
  wire [ALL_PORTS-1:0] ingress_counter_event_valid;
  wire [ALL_PORTS*CEV_W-1:0] ingress_counter_event_data;
  wire cls_counter_event_valid;
  wire [CEV_W-1:0] cls_counter_event_data;
  wire [1:0] fwd_counter_event_valid;
  wire [2*CEV_W-1:0] fwd_counter_event_data;
  wire [CEV_LOST_W-1:0] fwd_counter_event_lost;
  wire [ALL_PORTS-1:0] egress_counter_event_valid;
  wire [ALL_PORTS*CEV_W-1:0] egress_counter_event_data;
  wire cls_error_event_valid;
  wire [EEV_W-1:0] cls_error_event_data;
  wire fwd_error_event_valid;
  wire [EEV_W-1:0] fwd_error_event_data;

  wire [1:0] sync_counter_event_valid;
  wire [2*CEV_W-1:0] sync_counter_event_data;
  wire sync_error_event_valid;
  wire [EEV_W-1:0] sync_error_event_data;

  wire [CEV_STREAMS-1:0] counter_event_valid = {
    sync_counter_event_valid,
    egress_counter_event_valid,
    fwd_counter_event_valid,
    cls_counter_event_valid,
    ingress_counter_event_valid
  };
  wire [CEV_STREAMS*CEV_W-1:0] counter_event_data = {
    sync_counter_event_data,
    egress_counter_event_data,
    fwd_counter_event_data,
    cls_counter_event_data,
    ingress_counter_event_data
  };
  wire [EEV_STREAMS-1:0] error_event_valid = {
    sync_error_event_valid, fwd_error_event_valid, cls_error_event_valid
  };
  wire [EEV_STREAMS*EEV_W-1:0] error_event_data = {
    sync_error_event_data, fwd_error_event_data, cls_error_event_data
  };

  // Synchronization unit
  wire sync_en;
  wire pcf_capture_valid;
  wire [PCFC_W-1:0] pcf_capture_data;
  wire pcf_frame_valid;
  wire pcf_frame_ready;
  wire [RXB_W-1:0] pcf_frame_data;
  wire host_pcf_push_valid;
  wire [TIME_W-1:0] host_pcf_push_time;
  wire host_pcf_room;
  wire sync_corr_valid;
  wire [TIME_W-1:0] sync_corr_offset;
  wire sync_load_valid;
  wire [TIME_W-1:0] sync_load_offset;
  wire [ICYCLE_W-1:0] sync_load_cycle;
  wire [TIME_W-1:0] sync_load_start;
  wire tb_corr_refused_valid;
  wire tb_corr_refused_source;
  wire [RATE_W-1:0] sync_rate_adj;
  wire pcf_win_valid;
  wire [TIME_W-1:0] pcf_win_start;
  wire [TIME_W-1:0] pcf_win_end;
  wire [NET_PORTS-1:0] pcf_win_ports;
  wire sync_reg_wr_valid;
  wire [7:0] sync_reg_wr_addr;
  wire [31:0] sync_reg_wr_data;
  wire [3:0] sync_reg_wr_strb;
  wire sync_reg_wr_error;
  wire sync_reg_rd_valid;
  wire [7:0] sync_reg_rd_addr;
  wire [31:0] sync_reg_rd_data;
  wire sync_reg_rd_error;
  wire table_sync_done;
  wire [TBL_STATUS_W-1:0] table_sync_status;
  wire [TBL_DATA_W-1:0] table_sync_rdata;
  wire sync_state_pulse;
  wire [2:0] init_done = {timing_init_done, fwd_init_done, cls_init_done & bufsys_init_done};

  // 1G ports
  genvar port_index;
  generate
    for (port_index = 0; port_index < GMII_PORTS; port_index = port_index + 1) begin : g_port_1g
      als_port_1g #(
          .PORT(port_index)
      ) u_port (
          .clk                  (clk),
          .rst_n                (core_rst_n),
          .gmii_rx_clk          (gmii_rx_clk[port_index]),
          .gmii_rx_rst_n        (gmii_rx_rst_n[port_index]),
          .gmii_rxd             (gmii_rxd[port_index*8+:8]),
          .gmii_rx_dv           (gmii_rx_dv[port_index]),
          .gmii_rx_er           (gmii_rx_er[port_index]),
          .gmii_tx_clk          (gmii_tx_clk[port_index]),
          .gmii_tx_rst_n        (gmii_tx_rst_n[port_index]),
          .gmii_txd             (gmii_txd[port_index*8+:8]),
          .gmii_tx_en           (gmii_tx_en[port_index]),
          .gmii_tx_er           (gmii_tx_er[port_index]),
          .rx_queue_valid       (rx_queue_valid[port_index]),
          .rx_queue_ready       (rx_queue_ready[port_index]),
          .rx_queue_data        (rx_queue_data[port_index*RXB_W+:RXB_W]),
          .rx_queue_flush       (rx_queue_flush[port_index]),
          .tx_queue_valid       (tx_queue_valid[port_index]),
          .tx_queue_ready       (tx_queue_ready[port_index]),
          .tx_queue_data        (tx_queue_data[port_index*TXB_W+:TXB_W]),
          .tx_queue_flush       (tx_queue_flush[port_index]),
          .tx_queue_lost_valid  (tx_lost_valid[port_index]),
          .tx_queue_lost_count  (tx_lost_count[port_index*TX_LOST_W+:TX_LOST_W]),
          .tb_sample_toggle     (tb_sample_toggle),
          .tb_sample_local      (tb_sample_local),
          .tb_sample_offset     (tb_sample_offset),
          .tb_sample_offset_next(tb_sample_offset_next),
          .tb_sample_offset_eff (tb_sample_offset_eff),
          .tb_sample_rate       (tb_sample_rate),
          .tx_late_pulse        (tx_late_pulse[port_index]),
          .tx_abort_pulse       (tx_abort_pulse[port_index]),
          .rx_drop_pulse        (port_rx_drop_pulse[port_index])
      );
    end

    // 10G ports
    for (port_index = 0; port_index < XGMII_PORTS; port_index = port_index + 1) begin : g_port_10g
      als_port_10g #(
          .PORT(FIRST_XGMII_PORT + port_index)
      ) u_port (
          .clk                  (clk),
          .rst_n                (core_rst_n),
          .xgmii_rx_clk         (xgmii_rx_clk[port_index]),
          .xgmii_rx_rst_n       (xgmii_rx_rst_n[port_index]),
          .xgmii_rxd            (xgmii_rxd[port_index*64+:64]),
          .xgmii_rxc            (xgmii_rxc[port_index*8+:8]),
          .xgmii_tx_clk         (xgmii_tx_clk[port_index]),
          .xgmii_tx_rst_n       (xgmii_tx_rst_n[port_index]),
          .xgmii_txd            (xgmii_txd[port_index*64+:64]),
          .xgmii_txc            (xgmii_txc[port_index*8+:8]),
          .rx_queue_valid       (rx_queue_valid[FIRST_XGMII_PORT+port_index]),
          .rx_queue_ready       (rx_queue_ready[FIRST_XGMII_PORT+port_index]),
          .rx_queue_data        (rx_queue_data[(FIRST_XGMII_PORT+port_index)*RXB_W+:RXB_W]),
          .rx_queue_flush       (rx_queue_flush[FIRST_XGMII_PORT+port_index]),
          .tx_queue_valid       (tx_queue_valid[FIRST_XGMII_PORT+port_index]),
          .tx_queue_ready       (tx_queue_ready[FIRST_XGMII_PORT+port_index]),
          .tx_queue_data        (tx_queue_data[(FIRST_XGMII_PORT+port_index)*TXB_W+:TXB_W]),
          .tx_queue_flush       (tx_queue_flush[FIRST_XGMII_PORT+port_index]),
          .tx_queue_lost_valid  (tx_lost_valid[FIRST_XGMII_PORT+port_index]),
          .tx_queue_lost_count  (tx_lost_count[(FIRST_XGMII_PORT+port_index)*TX_LOST_W+:TX_LOST_W]),
          .tb_sample_toggle     (tb_sample_toggle),
          .tb_sample_local      (tb_sample_local),
          .tb_sample_offset     (tb_sample_offset),
          .tb_sample_offset_next(tb_sample_offset_next),
          .tb_sample_offset_eff (tb_sample_offset_eff),
          .tb_sample_rate       (tb_sample_rate),
          .tx_late_pulse        (tx_late_pulse[FIRST_XGMII_PORT+port_index]),
          .tx_abort_pulse       (tx_abort_pulse[FIRST_XGMII_PORT+port_index]),
          .rx_drop_pulse        (port_rx_drop_pulse[FIRST_XGMII_PORT+port_index])
      );
    end
  endgenerate

  // The host port has no FIFO reset of its own
  assign rx_queue_flush[HOST_PORT] = 1'b0;
  assign tx_queue_flush[HOST_PORT] = 1'b0;
  assign tx_lost_valid[HOST_PORT] = 1'b0;
  assign tx_lost_count[HOST_PORT*TX_LOST_W+:TX_LOST_W] = {TX_LOST_W{1'b0}};

  als_host u_host (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .sys_ready          (sys_ready),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tkeep       (s_axis_tkeep),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tlast       (s_axis_tlast),
      .s_axis_tuser       (s_axis_tuser),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tuser       (m_axis_tuser),
      .rx_queue_valid     (rx_queue_valid[HOST_PORT]),
      .rx_queue_ready     (rx_queue_ready[HOST_PORT]),
      .rx_queue_data      (rx_queue_data[HOST_PORT*RXB_W+:RXB_W]),
      .tx_queue_valid     (tx_queue_valid[HOST_PORT]),
      .tx_queue_ready     (tx_queue_ready[HOST_PORT]),
      .tx_queue_data      (tx_queue_data[HOST_PORT*TXB_W+:TXB_W]),
      .cfg_pcf_to_host    (cfg_pcf_to_host),
      .pcf_frame_valid    (pcf_frame_valid),
      .pcf_frame_ready    (pcf_frame_ready),
      .pcf_frame_data     (pcf_frame_data),
      .host_pcf_push_valid(host_pcf_push_valid),
      .host_pcf_push_time (host_pcf_push_time),
      .host_pcf_room      (host_pcf_room)
  );

  als_bufsys u_bufsys (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .sys_ready           (sys_ready),
      .rx_queue_valid      (rx_queue_valid),
      .rx_queue_ready      (rx_queue_ready),
      .rx_queue_data       (rx_queue_data),
      .rx_queue_flush      (rx_queue_flush),
      .cfg_port_en         (cfg_port_en),
      .cfg_rtag_etype      (cfg_rtag_etype),
      .cfg_pcf_etype       (cfg_pcf_etype),
      .cfg_quota           (cfg_quota),
      .cfg_rsv_tt          (cfg_rsv_tt),
      .cfg_rsv_pcf         (cfg_rsv_pcf),
      .tb_local            (tb_local),
      .lookup_request_valid(lookup_request_valid),
      .lookup_request_ready(lookup_request_ready),
      .lookup_request_data (lookup_request_data),
      .lookup_result_valid (lookup_result_valid),
      .lookup_result_data  (lookup_result_data),
      .commit_request_valid(commit_request_valid),
      .commit_request_ready(commit_request_ready),
      .commit_request_data (commit_request_data),
      .reference_valid     (reference_valid),
      .reference_ready     (reference_ready),
      .reference_data      (reference_data),
      .filter_release_valid(filter_release_valid),
      .filter_release_ready(filter_release_ready),
      .filter_release_data (filter_release_data),
      .rd_req              (rd_req),
      .rd_cell             (rd_cell),
      .rd_half             (rd_half),
      .rd_first            (rd_first),
      .rd_race             (rd_race),
      .rd_gnt              (rd_gnt),
      .rd_valid            (rd_valid),
      .rd_port             (rd_port),
      .rd_resp_half        (rd_resp_half),
      .rd_data             (rd_data),
      .rd_next             (rd_next),
      .egress_release_valid(egress_release_valid),
      .egress_release_ready(egress_release_ready),
      .egress_release_data (egress_release_data),
      .counter_event_valid (ingress_counter_event_valid),
      .counter_event_data  (ingress_counter_event_data),
      .status_free_cells   (status_free_cells),
      .status_class_cells  (status_class_cells),
      .init_done           (bufsys_init_done)
  );

  als_cls u_cls (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .lookup_request_valid      (lookup_request_valid),
      .lookup_request_ready      (lookup_request_ready),
      .lookup_request_data       (lookup_request_data),
      .lookup_result_valid       (lookup_result_valid),
      .lookup_result_data        (lookup_result_data),
      .cfg_port_en               (cfg_port_en),
      .cfg_port_es               (cfg_port_es),
      .cfg_flood_mask            (cfg_flood_mask),
      .cfg_switch_mac            (cfg_switch_mac),
      .cfg_pcf_etype             (cfg_pcf_etype),
      .cfg_pcf_to_host           (cfg_pcf_to_host),
      .tb_grid_length            (tb_grid_length),
      .tb_grid_offset            (tb_grid_offset),
      .tb_cycle_start            (tb_cycle_start),
      .tb_cycle_num              (tb_cycle_num),
      .tb_local                  (tb_local),
      .schedule_bank_active      (schedule_bank_active),
      .schedule_bank_switch_cycle(schedule_bank_switch_cycle),
      .table_req_valid           (table_req_valid),
      .table_req_target          (table_req_target),
      .table_req_op              (table_req_op),
      .table_req_addr            (table_req_addr),
      .table_req_wdata           (table_req_wdata),
      .table_done                (table_cls_done),
      .table_status              (table_cls_status),
      .table_rdata               (table_cls_rdata),
      .counter_event_valid       (cls_counter_event_valid),
      .counter_event_data        (cls_counter_event_data),
      .error_event_valid         (cls_error_event_valid),
      .error_event_data          (cls_error_event_data),
      .init_done                 (cls_init_done)
  );

  als_fwd u_fwd (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .commit_request_valid(commit_request_valid),
      .commit_request_ready(commit_request_ready),
      .commit_request_data (commit_request_data),
      .reference_valid     (reference_valid),
      .reference_ready     (reference_ready),
      .reference_data      (reference_data),
      .rel_valid           (filter_release_valid),
      .rel_ready           (filter_release_ready),
      .rel_data            (filter_release_data),
      .schedule_event_valid(schedule_event_valid),
      .schedule_event_ready(schedule_event_ready),
      .schedule_event_data (schedule_event_data),
      .event_done_valid    (event_done_valid),
      .event_done_port     (event_done_port),
      .launch_request_valid(launch_request_valid),
      .launch_request_ready(launch_request_ready),
      .launch_request_data (launch_request_data),
      .queue_nonempty      (queue_nonempty),
      .queue_head          (queue_head),
      .queue_pop_valid     (queue_pop_valid),
      .queue_pop_index     (queue_pop_index),
      .cfg_port_es         (cfg_port_es),
      .cfg_port_hold       (cfg_port_hold),
      .cfg_seq_window      (cfg_seq_window),
      .cfg_seq_resync      (cfg_seq_resync),
      .cfg_pool_rsv_pcf    (cfg_pool_rsv_pcf),
      .cfg_pool_rsv_race   (cfg_pool_rsv_race),
      .cfg_qlim_cells      (cfg_qlim_cells),
      .tb_cycle_num        (tb_cycle_num),
      .tb_cycle_pulse      (tb_cycle_pulse),
      .table_req_valid     (table_req_valid),
      .table_req_target    (table_req_target),
      .table_req_op        (table_req_op),
      .table_req_addr      (table_req_addr),
      .table_req_wdata     (table_req_wdata),
      .table_done          (table_fwd_done),
      .table_status        (table_fwd_status),
      .table_rdata         (table_fwd_rdata),
      .counter_event_valid (fwd_counter_event_valid),
      .counter_event_data  (fwd_counter_event_data),
      .counter_event_lost  (fwd_counter_event_lost),
      .error_event_valid   (fwd_error_event_valid),
      .error_event_data    (fwd_error_event_data),
      .status_pool_free    (status_pool_free),
      .init_done           (fwd_init_done),
      .cfg_sync_en         (sync_en),
      .pcf_capture_valid   (pcf_capture_valid),
      .pcf_capture_data    (pcf_capture_data),
      .host_pcf_push_valid (host_pcf_push_valid),
      .host_pcf_push_time  (host_pcf_push_time),
      .host_pcf_room       (host_pcf_room)
  );

  als_timing u_timing (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .cfg_tb_rate               (cfg_tb_rate),
      .cfg_icycle_len            (cfg_icycle_len),
      .cfg_cluster_k             (cfg_cluster_k),
      .cfg_tb_corr_valid         (cfg_tb_corr_valid),
      .cfg_tb_corr_offset        (cfg_tb_corr_offset),
      .tb_local                  (tb_local),
      .tb_cluster                (tb_cluster),
      .tb_offset                 (tb_offset),
      .tb_cycle_start            (tb_cycle_start),
      .tb_grid_offset            (tb_grid_offset),
      .tb_grid_length            (tb_grid_length),
      .tb_cluster_ns             (tb_cluster_ns),
      .tb_cycle_num              (tb_cycle_num),
      .tb_cycle_pulse            (tb_cycle_pulse),
      .tb_sample_toggle          (tb_sample_toggle),
      .tb_sample_local           (tb_sample_local),
      .tb_sample_offset          (tb_sample_offset),
      .tb_sample_offset_next     (tb_sample_offset_next),
      .tb_sample_offset_eff      (tb_sample_offset_eff),
      .tb_sample_rate            (tb_sample_rate),
      .cfg_sc_switch_req         (cfg_sc_switch_req),
      .cfg_sc_tt_en              (cfg_sc_tt_en),
      .schedule_bank_active      (schedule_bank_active),
      .schedule_switch_pending   (schedule_switch_pending),
      .schedule_bank_switch_cycle(schedule_bank_switch_cycle),
      .table_req_valid           (table_req_valid),
      .table_req_target          (table_req_target),
      .table_req_op              (table_req_op),
      .table_req_addr            (table_req_addr),
      .table_req_wdata           (table_req_wdata),
      .table_done                (table_timing_done),
      .table_status              (table_timing_status),
      .table_rdata               (table_timing_rdata),
      .schedule_event_valid      (schedule_event_valid),
      .schedule_event_ready      (schedule_event_ready),
      .schedule_event_data       (schedule_event_data),
      .event_done_valid          (event_done_valid),
      .event_done_port           (event_done_port),
      .launch_request_valid      (launch_request_valid),
      .launch_request_ready      (launch_request_ready),
      .launch_request_data       (launch_request_data),
      .queue_nonempty            (queue_nonempty),
      .queue_head                (queue_head),
      .queue_pop_valid           (queue_pop_valid),
      .queue_pop_index           (queue_pop_index),
      .rd_req                    (rd_req),
      .rd_cell                   (rd_cell),
      .rd_half                   (rd_half),
      .rd_first                  (rd_first),
      .rd_race                   (rd_race),
      .rd_gnt                    (rd_gnt),
      .rd_valid                  (rd_valid),
      .rd_port                   (rd_port),
      .rd_resp_half              (rd_resp_half),
      .rd_data                   (rd_data),
      .rd_next                   (rd_next),
      .egress_release_valid      (egress_release_valid),
      .egress_release_ready      (egress_release_ready),
      .egress_release_data       (egress_release_data),
      .tx_queue_valid            (tx_queue_valid),
      .tx_queue_ready            (tx_queue_ready),
      .tx_queue_data             (tx_queue_data),
      .tx_queue_flush            (tx_queue_flush),
      .tx_queue_lost_valid       (tx_lost_valid),
      .tx_queue_lost_count       (tx_lost_count),
      .cfg_port_shuffle          (cfg_port_shuffle),
      .pcf_win_valid             (pcf_win_valid),
      .pcf_win_start             (pcf_win_start),
      .pcf_win_end               (pcf_win_end),
      .pcf_win_ports             (pcf_win_ports),
      .sync_corr_valid           (sync_corr_valid),
      .sync_corr_offset          (sync_corr_offset),
      .sync_rate_adj             (sync_rate_adj),
      .sync_load_valid           (sync_load_valid),
      .sync_load_offset          (sync_load_offset),
      .sync_load_cycle           (sync_load_cycle),
      .sync_load_start           (sync_load_start),
      .tb_corr_refused_valid     (tb_corr_refused_valid),
      .tb_corr_refused_source    (tb_corr_refused_source),
      .counter_event_valid       (egress_counter_event_valid),
      .counter_event_data        (egress_counter_event_data),
      .init_done                 (timing_init_done)
  );

  als_sync u_sync (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .sys_ready             (sys_ready),
      .pcf_capture_valid     (pcf_capture_valid),
      .pcf_capture_data      (pcf_capture_data),
      .sync_en               (sync_en),
      .pcf_frame_valid       (pcf_frame_valid),
      .pcf_frame_ready       (pcf_frame_ready),
      .pcf_frame_data        (pcf_frame_data),
      .tb_local              (tb_local),
      .tb_cluster            (tb_cluster),
      .tb_offset             (tb_offset),
      .tb_grid_offset        (tb_grid_offset),
      .tb_cycle_start        (tb_cycle_start),
      .tb_cycle_num          (tb_cycle_num),
      .tb_cycle_pulse        (tb_cycle_pulse),
      .cfg_icycle_len        (cfg_icycle_len),
      .cfg_tb_rate           (cfg_tb_rate),
      .cfg_switch_mac        (cfg_switch_mac),
      .cfg_pcf_etype         (cfg_pcf_etype),
      .sync_corr_valid       (sync_corr_valid),
      .sync_corr_offset      (sync_corr_offset),
      .sync_load_valid       (sync_load_valid),
      .sync_load_offset      (sync_load_offset),
      .sync_load_cycle       (sync_load_cycle),
      .sync_load_start       (sync_load_start),
      .tb_corr_refused_valid (tb_corr_refused_valid),
      .tb_corr_refused_source(tb_corr_refused_source),
      .sync_rate_adj         (sync_rate_adj),
      .pcf_win_valid         (pcf_win_valid),
      .pcf_win_start         (pcf_win_start),
      .pcf_win_end           (pcf_win_end),
      .pcf_win_ports         (pcf_win_ports),
      .reg_wr_valid          (sync_reg_wr_valid),
      .reg_wr_addr           (sync_reg_wr_addr),
      .reg_wr_data           (sync_reg_wr_data),
      .reg_wr_strb           (sync_reg_wr_strb),
      .reg_wr_error          (sync_reg_wr_error),
      .reg_rd_valid          (sync_reg_rd_valid),
      .reg_rd_addr           (sync_reg_rd_addr),
      .reg_rd_data           (sync_reg_rd_data),
      .reg_rd_error          (sync_reg_rd_error),
      .table_req_valid       (table_req_valid),
      .table_req_target      (table_req_target),
      .table_req_op          (table_req_op),
      .table_req_addr        (table_req_addr),
      .table_req_wdata       (table_req_wdata),
      .table_done            (table_sync_done),
      .table_status          (table_sync_status),
      .table_rdata           (table_sync_rdata),
      .counter_event_valid   (sync_counter_event_valid),
      .counter_event_data    (sync_counter_event_data),
      .error_event_valid     (sync_error_event_valid),
      .error_event_data      (sync_error_event_data),
      .state_pulse           (sync_state_pulse)
  );

  als_regs u_regs (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .irq                    (irq),
      .sys_ready              (sys_ready),
      .table_req_valid        (table_req_valid),
      .table_req_target       (table_req_target),
      .table_req_op           (table_req_op),
      .table_req_addr         (table_req_addr),
      .table_req_wdata        (table_req_wdata),
      .table_cls_done         (table_cls_done),
      .table_cls_status       (table_cls_status),
      .table_cls_rdata        (table_cls_rdata),
      .table_fwd_done         (table_fwd_done),
      .table_fwd_status       (table_fwd_status),
      .table_fwd_rdata        (table_fwd_rdata),
      .table_timing_done      (table_timing_done),
      .table_timing_status    (table_timing_status),
      .table_timing_rdata     (table_timing_rdata),
      .table_sync_done        (table_sync_done),
      .table_sync_status      (table_sync_status),
      .table_sync_rdata       (table_sync_rdata),
      .sync_reg_wr_valid      (sync_reg_wr_valid),
      .sync_reg_wr_addr       (sync_reg_wr_addr),
      .sync_reg_wr_data       (sync_reg_wr_data),
      .sync_reg_wr_strb       (sync_reg_wr_strb),
      .sync_reg_wr_error      (sync_reg_wr_error),
      .sync_reg_rd_valid      (sync_reg_rd_valid),
      .sync_reg_rd_addr       (sync_reg_rd_addr),
      .sync_reg_rd_data       (sync_reg_rd_data),
      .sync_reg_rd_error      (sync_reg_rd_error),
      .sync_state_pulse       (sync_state_pulse),
      .counter_event_valid    (counter_event_valid),
      .counter_event_data     (counter_event_data),
      .fwd_counter_event_lost (fwd_counter_event_lost),
      .error_event_valid      (error_event_valid),
      .error_event_data       (error_event_data),
      .tx_late_pulse          (tx_late_pulse),
      .tx_abort_pulse         (tx_abort_pulse),
      .rx_drop_pulse          (port_rx_drop_pulse),
      .tb_corr_refused_valid  (tb_corr_refused_valid),
      .tb_corr_refused_source (tb_corr_refused_source),
      .init_done              (init_done),
      .status_free_cells      (status_free_cells),
      .status_class_cells     (status_class_cells),
      .status_pool_free       (status_pool_free),
      .tb_cluster_ns          (tb_cluster_ns),
      .tb_cycle_num           (tb_cycle_num),
      .schedule_bank_active   (schedule_bank_active),
      .schedule_switch_pending(schedule_switch_pending),
      .cfg_port_en            (cfg_port_en),
      .cfg_port_es            (cfg_port_es),
      .cfg_port_hold          (cfg_port_hold),
      .cfg_port_shuffle       (cfg_port_shuffle),
      .cfg_flood_mask         (cfg_flood_mask),
      .cfg_switch_mac         (cfg_switch_mac),
      .cfg_rtag_etype         (cfg_rtag_etype),
      .cfg_pcf_etype          (cfg_pcf_etype),
      .cfg_pcf_to_host        (cfg_pcf_to_host),
      .cfg_quota              (cfg_quota),
      .cfg_rsv_tt             (cfg_rsv_tt),
      .cfg_rsv_pcf            (cfg_rsv_pcf),
      .cfg_seq_window         (cfg_seq_window),
      .cfg_seq_resync         (cfg_seq_resync),
      .cfg_pool_rsv_pcf       (cfg_pool_rsv_pcf),
      .cfg_pool_rsv_race      (cfg_pool_rsv_race),
      .cfg_qlim_cells         (cfg_qlim_cells),
      .cfg_icycle_len         (cfg_icycle_len),
      .cfg_cluster_k          (cfg_cluster_k),
      .cfg_tb_rate            (cfg_tb_rate),
      .cfg_tb_corr_valid      (cfg_tb_corr_valid),
      .cfg_tb_corr_offset     (cfg_tb_corr_offset),
      .cfg_sc_switch_req      (cfg_sc_switch_req),
      .cfg_sc_tt_en           (cfg_sc_tt_en)
  );

endmodule
