// Register block: AXI4-Lite slave over the configuration and status
// registers, the table command that drives the table bus or the counter
// engine, the error log and the interrupt. The slave takes one write and
// one read at a time and answers two cycles after the address; its ready
// signals stay low in reset. sys_ready rises once every table owner and
// the counter RAM are clear.
module als_regs (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    sys_ready,
    tbl_req_valid,
    tbl_req_target,
    tbl_req_op,
    tbl_req_addr,
    tbl_req_wdata,
    tbl_cls_done,
    tbl_cls_status,
    tbl_cls_rdata,
    tbl_fwd_done,
    tbl_fwd_status,
    tbl_fwd_rdata,
    tbl_tim_done,
    tbl_tim_status,
    tbl_tim_rdata,
    cev_valid,
    cev_data,
    eev_valid,
    eev_data,
    tx_late_pulse,
    tx_abort_pulse,
    init_done,
    sts_free_cells,
    sts_class_cells,
    sts_pool_free,
    tb_cluster_ns,
    tb_cycle_num,
    sc_bank_active,
    sc_switch_pending,
    cfg_port_en,
    cfg_port_es,
    cfg_port_hold,
    cfg_port_shuffle,
    cfg_flood_mask,
    cfg_switch_mac,
    cfg_rtag_etype,
    cfg_pcf_etype,
    cfg_pcf_to_host,
    cfg_quota,
    cfg_rsv_tt,
    cfg_rsv_pcf,
    cfg_pool_rsv_pcf,
    cfg_pool_rsv_race,
    cfg_qlim_cells,
    cfg_seq_window,
    cfg_seq_resync,
    cfg_tb_rate,
    cfg_icycle_len,
    cfg_cluster_k,
    cfg_tb_corr_valid,
    cfg_tb_corr_offset,
    cfg_sc_switch_req,
    cfg_sc_tt_en
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_regmap.vh"

  input wire clk;
  input wire rst_n;

  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output reg [1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output reg s_axil_arready;
  output reg [AXIL_DATA_W-1:0] s_axil_rdata;
  output reg [1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input wire s_axil_rready;

  output reg irq;
  output reg sys_ready;

  output reg tbl_req_valid;
  output reg [TBL_TARGET_W-1:0] tbl_req_target;
  output reg [TBL_OP_W-1:0] tbl_req_op;
  output reg [TBL_ADDR_W-1:0] tbl_req_addr;
  output reg [TBL_DATA_W-1:0] tbl_req_wdata;
  input wire tbl_cls_done;
  input wire [TBL_STATUS_W-1:0] tbl_cls_status;
  input wire [TBL_DATA_W-1:0] tbl_cls_rdata;
  input wire tbl_fwd_done;
  input wire [TBL_STATUS_W-1:0] tbl_fwd_status;
  input wire [TBL_DATA_W-1:0] tbl_fwd_rdata;
  input wire tbl_tim_done;
  input wire [TBL_STATUS_W-1:0] tbl_tim_status;
  input wire [TBL_DATA_W-1:0] tbl_tim_rdata;

  input wire [CEV_STREAMS-1:0] cev_valid;
  input wire [CEV_STREAMS*CEV_W-1:0] cev_data;
  input wire [EEV_STREAMS-1:0] eev_valid;
  input wire [EEV_STREAMS*EEV_W-1:0] eev_data;
  input wire [NET_PORTS-1:0] tx_late_pulse;
  input wire [NET_PORTS-1:0] tx_abort_pulse;
  input wire [2:0] init_done;

  input wire [CELL_COUNT_W-1:0] sts_free_cells;
  input wire [4*CELL_COUNT_W-1:0] sts_class_cells;
  input wire [QPOOL_W:0] sts_pool_free;
  input wire [FULL_NS_W-1:0] tb_cluster_ns;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire sc_bank_active;
  input wire sc_switch_pending;

  output reg [PORT_MASK_W-1:0] cfg_port_en;
  output reg [PORT_MASK_W-1:0] cfg_port_es;
  output reg [PORT_MASK_W-1:0] cfg_port_hold;
  output reg [PORT_MASK_W-1:0] cfg_port_shuffle;
  output reg [ALL_PORTS*PORT_MASK_W-1:0] cfg_flood_mask;
  output reg [MAC_W-1:0] cfg_switch_mac;
  output reg [ETYPE_W-1:0] cfg_rtag_etype;
  output reg [ETYPE_W-1:0] cfg_pcf_etype;
  output reg cfg_pcf_to_host;
  output reg [4*CELL_COUNT_W-1:0] cfg_quota;
  output reg [CELL_COUNT_W-1:0] cfg_rsv_tt;
  output reg [CELL_COUNT_W-1:0] cfg_rsv_pcf;
  output reg [QPOOL_W-1:0] cfg_pool_rsv_pcf;
  output reg [QPOOL_W-1:0] cfg_pool_rsv_race;
  output reg [QUEUES*CELL_COUNT_W-1:0] cfg_qlim_cells;
  output reg [SEQ_W-1:0] cfg_seq_window;
  output reg [7:0] cfg_seq_resync;
  output reg [RATE_W-1:0] cfg_tb_rate;
  output reg [31:0] cfg_icycle_len;
  output reg [2:0] cfg_cluster_k;
  output reg cfg_tb_corr_valid;
  output reg [TIME_W-1:0] cfg_tb_corr_offset;
  output reg cfg_sc_switch_req;
  output reg cfg_sc_tt_en;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam CLASSES = 4;
  localparam TBL_WORDS = TBL_DATA_W / AXIL_DATA_W;
  localparam integer QIDX_PCF = {30'd0, QTYPE_PCF};
  localparam integer QIDX_RACE = {30'd0, QTYPE_RACE};
  localparam integer QIDX_RC = {30'd0, QTYPE_RC};
  localparam integer QIDX_BE = {30'd0, QTYPE_BE};

  integer i;

  function [AXIL_ADDR_W-1:0] slot_addr;
    input [AXIL_ADDR_W-1:0] base;
    input [AXIL_ADDR_W-3:0] index;
    begin
      slot_addr = base + {index, 2'b00};
    end
  endfunction


  // Write channel
  reg axil_wr_ready;
  wire wr_fire = axil_wr_ready & s_axil_awvalid & s_axil_wvalid;
  wire [AXIL_ADDR_W-1:0] wr_addr = {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
  wire [31:0] wr_data = s_axil_wdata;
  wire [3:0] wr_strb = s_axil_wstrb;
  wire [31:0] wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  assign s_axil_awready = axil_wr_ready;
  assign s_axil_wready  = axil_wr_ready;

  // Read channel
  wire rd_fire = s_axil_arready & s_axil_arvalid;
  wire [AXIL_ADDR_W-1:0] rd_addr = {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};

  // Every register is a word and every access is allowed, so the protection
  // bits and the byte offset of the address are not decoded
  wire unused_ok = &{1'b0, s_axil_awprot, s_axil_awaddr[1:0], s_axil_arprot, s_axil_araddr[1:0]};

  // Table command state
  reg tbl_busy;
  reg tbl_done_flag;
  reg tbl_timeout;
  reg [TBL_STATUS_W-1:0] tbl_result;
  reg tbl_wait_bus;
  reg [TBL_TIMEOUT_W-1:0] tbl_timer;
  reg cnt_cmd_valid;
  wire cnt_cmd_done;
  wire [TBL_STATUS_W-1:0] cnt_cmd_status;
  wire [TBL_DATA_W-1:0] cnt_cmd_rdata;
  wire cnt_clear_done;
  wire [5:0] cnt_lost_count;

  // Status and interrupt state
  reg [IRQ_W-1:0] irq_status;
  reg [IRQ_W-1:0] irq_enable;
  reg [31:0] cnt_lost;
  reg [31:0] cluster_ns_hi;

  wire elog_head_valid;
  wire [FULL_NS_W-1:0] elog_head_time;
  wire [EEV_W-1:0] elog_head_info;
  wire [ELOG_COUNT_W-1:0] elog_count;
  wire [31:0] elog_overflow;
  wire elog_write_pulse;
  wire elog_overflow_pulse;

  // Read data
  reg [31:0] rd_value;
  reg rd_mapped;
  integer n;

  always @(*) begin
    begin
      rd_value  = 32'd0;
      rd_mapped = 1'b1;
      case (rd_addr)
        REG_ID: rd_value = RST_ID;
        REG_SYS_STATUS: begin
          rd_value[SYS_STATUS_READY_BIT] = sys_ready;
          rd_value[SYS_STATUS_CNT_CLEAR_BIT] = cnt_clear_done;
          rd_value[SYS_STATUS_INIT_LSB+:SYS_STATUS_INIT_W] = init_done;
        end
        REG_IRQ_STATUS: rd_value[IRQ_W-1:0] = irq_status;
        REG_IRQ_ENABLE: rd_value[IRQ_W-1:0] = irq_enable;
        REG_CNT_LOST: rd_value = cnt_lost;
        REG_PORT_EN: rd_value[PORT_MASK_W-1:0] = cfg_port_en;
        REG_PORT_ES: rd_value[PORT_MASK_W-1:0] = cfg_port_es;
        REG_PORT_HOLD: rd_value[PORT_MASK_W-1:0] = cfg_port_hold;
        REG_PORT_SHUFFLE: rd_value[PORT_MASK_W-1:0] = cfg_port_shuffle;
        REG_HOST_CTRL: rd_value[HOST_CTRL_PCF_TO_HOST_BIT] = cfg_pcf_to_host;
        REG_SWITCH_MAC_LO: rd_value = cfg_switch_mac[31:0];
        REG_SWITCH_MAC_HI: rd_value[15:0] = cfg_switch_mac[47:32];
        REG_RTAG_ETYPE: rd_value[ETYPE_W-1:0] = cfg_rtag_etype;
        REG_PCF_ETYPE: rd_value[ETYPE_W-1:0] = cfg_pcf_etype;
        REG_RSV_TT: rd_value[CELL_COUNT_W-1:0] = cfg_rsv_tt;
        REG_RSV_PCF: rd_value[CELL_COUNT_W-1:0] = cfg_rsv_pcf;
        REG_POOL_RSV_PCF: rd_value[QPOOL_W-1:0] = cfg_pool_rsv_pcf;
        REG_POOL_RSV_RACE: rd_value[QPOOL_W-1:0] = cfg_pool_rsv_race;
        REG_TB_RATE_LO: rd_value = cfg_tb_rate[31:0];
        REG_TB_RATE_HI: rd_value[RATE_W-33:0] = cfg_tb_rate[RATE_W-1:32];
        REG_ICYCLE_LEN: rd_value = cfg_icycle_len;
        REG_CLUSTER_K: rd_value[2:0] = cfg_cluster_k;
        REG_TB_CORR_LO: rd_value = cfg_tb_corr_offset[31:0];
        REG_TB_CORR_HI: rd_value = cfg_tb_corr_offset[63:32];
        REG_TB_CORR_CTRL: rd_value = 32'd0;
        REG_SC_CTRL: rd_value[SC_CTRL_TT_EN_BIT] = cfg_sc_tt_en;
        REG_SC_STATUS: begin
          rd_value[SC_STATUS_BANK_BIT] = sc_bank_active;
          rd_value[SC_STATUS_PENDING_BIT] = sc_switch_pending;
        end
        REG_SEQ_WINDOW: rd_value[SEQ_W-1:0] = cfg_seq_window;
        REG_SEQ_RESYNC: rd_value[7:0] = cfg_seq_resync;
        REG_FREE_CELLS: rd_value[CELL_COUNT_W-1:0] = sts_free_cells;
        REG_POOL_FREE: rd_value[QPOOL_W:0] = sts_pool_free;
        REG_CLUSTER_NS_LO: rd_value = tb_cluster_ns[31:0];
        REG_CLUSTER_NS_HI: rd_value = cluster_ns_hi;
        REG_ICYCLE_NUM: rd_value = tb_cycle_num;
        REG_TBL_ADDR: rd_value[TBL_ADDR_W-1:0] = tbl_req_addr;
        REG_TBL_CMD: begin
          rd_value[TBL_CMD_TARGET_LSB+:TBL_TARGET_W] = tbl_req_target;
          rd_value[TBL_CMD_OP_LSB+:TBL_OP_W] = tbl_req_op;
          rd_value[TBL_CMD_GO_BIT] = tbl_busy;
        end
        REG_TBL_STATUS: begin
          rd_value[TBL_STATUS_BUSY_BIT] = tbl_busy;
          rd_value[TBL_STATUS_DONE_BIT] = tbl_done_flag;
          rd_value[TBL_STATUS_RESULT_LSB+:TBL_STATUS_W] = tbl_result;
          rd_value[TBL_STATUS_TIMEOUT_BIT] = tbl_timeout;
        end
        REG_ELOG_STATUS: rd_value[ELOG_COUNT_W-1:0] = elog_count;
        REG_ELOG_TIME_LO: rd_value = elog_head_valid ? elog_head_time[31:0] : 32'd0;
        REG_ELOG_TIME_HI: rd_value = elog_head_valid ? elog_head_time[63:32] : 32'd0;
        REG_ELOG_INFO: begin
          if (elog_head_valid) begin
            rd_value[ELOG_INFO_CODE_LSB+:EEV_CODE_W] = elog_head_info[EEV_CODE_LSB+:EEV_CODE_W];
            rd_value[ELOG_INFO_PORT_LSB+:PORT_W] = elog_head_info[EEV_PORT_LSB+:PORT_W];
            rd_value[ELOG_INFO_FLOW_LSB+:FLOW_W] = elog_head_info[EEV_FLOW_LSB+:FLOW_W];
            rd_value[ELOG_INFO_VALID_BIT] = 1'b1;
          end
        end
        REG_ELOG_POP: rd_value = 32'd0;
        REG_ELOG_OVERFLOW: rd_value = elog_overflow;
        default: begin
          rd_mapped = 1'b0;
          for (n = 0; n < ALL_PORTS; n = n + 1) begin
            if (rd_addr == slot_addr(REG_FLOOD_MASK_BASE, n[AXIL_ADDR_W-3:0])) begin
              rd_value[PORT_MASK_W-1:0] = cfg_flood_mask[n*PORT_MASK_W+:PORT_MASK_W];
              rd_mapped = 1'b1;
            end
          end
          for (n = 0; n < CLASSES; n = n + 1) begin
            if (rd_addr == slot_addr(REG_QUOTA_BASE, n[AXIL_ADDR_W-3:0])) begin
              rd_value[CELL_COUNT_W-1:0] = cfg_quota[n*CELL_COUNT_W+:CELL_COUNT_W];
              rd_mapped = 1'b1;
            end
            if (rd_addr == slot_addr(REG_CLASS_CELLS_BASE, n[AXIL_ADDR_W-3:0])) begin
              rd_value[CELL_COUNT_W-1:0] = sts_class_cells[n*CELL_COUNT_W+:CELL_COUNT_W];
              rd_mapped = 1'b1;
            end
          end
          for (n = 0; n < QUEUES; n = n + 1) begin
            if (rd_addr == slot_addr(REG_QLIM_BASE, n[AXIL_ADDR_W-3:0])) begin
              rd_value[CELL_COUNT_W-1:0] = cfg_qlim_cells[n*CELL_COUNT_W+:CELL_COUNT_W];
              rd_mapped = 1'b1;
            end
          end
          for (n = 0; n < TBL_WORDS; n = n + 1) begin
            if (rd_addr == slot_addr(REG_TBL_DATA_BASE, n[AXIL_ADDR_W-3:0])) begin
              rd_value  = tbl_req_wdata[n*32+:32];
              rd_mapped = 1'b1;
            end
          end
        end
      endcase
    end
  end


  // Address decode
  wire wr_is_flood = (wr_addr >= REG_FLOOD_MASK_BASE) &&
      (wr_addr < REG_FLOOD_MASK_BASE + 4 * ALL_PORTS);
  wire wr_is_quota = (wr_addr >= REG_QUOTA_BASE) && (wr_addr < REG_QUOTA_BASE + 4 * CLASSES);
  wire wr_is_qlim = (wr_addr >= REG_QLIM_BASE) && (wr_addr < REG_QLIM_BASE + 4 * QUEUES);
  wire wr_is_tbl_data = (wr_addr >= REG_TBL_DATA_BASE) &&
      (wr_addr < REG_TBL_DATA_BASE + 4 * TBL_WORDS);
  wire wr_is_class = (wr_addr >= REG_CLASS_CELLS_BASE) &&
      (wr_addr < REG_CLASS_CELLS_BASE + 4 * CLASSES);
  reg wr_mapped;

  always @(*) begin
    case (wr_addr)
      REG_ID, REG_SYS_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CNT_LOST, REG_PORT_EN,
          REG_PORT_ES, REG_PORT_HOLD, REG_PORT_SHUFFLE, REG_HOST_CTRL, REG_SWITCH_MAC_LO,
          REG_SWITCH_MAC_HI, REG_RTAG_ETYPE, REG_PCF_ETYPE, REG_RSV_TT, REG_RSV_PCF,
          REG_POOL_RSV_PCF, REG_POOL_RSV_RACE, REG_TB_RATE_LO, REG_TB_RATE_HI, REG_ICYCLE_LEN,
          REG_CLUSTER_K, REG_TB_CORR_LO, REG_TB_CORR_HI, REG_TB_CORR_CTRL, REG_SC_CTRL,
          REG_SC_STATUS, REG_SEQ_WINDOW, REG_SEQ_RESYNC, REG_FREE_CELLS, REG_POOL_FREE,
          REG_CLUSTER_NS_LO, REG_CLUSTER_NS_HI, REG_ICYCLE_NUM, REG_TBL_ADDR, REG_TBL_CMD,
          REG_TBL_STATUS, REG_ELOG_STATUS, REG_ELOG_TIME_LO, REG_ELOG_TIME_HI, REG_ELOG_INFO,
          REG_ELOG_POP, REG_ELOG_OVERFLOW:
      wr_mapped = 1'b1;
      default: wr_mapped = wr_is_flood | wr_is_quota | wr_is_qlim | wr_is_tbl_data | wr_is_class;
    endcase
  end

  // Table shadow writes are refused while a command runs
  wire wr_tbl_shadow = wr_is_tbl_data || (wr_addr == REG_TBL_ADDR) || (wr_addr == REG_TBL_CMD);
  wire wr_go = (wr_addr == REG_TBL_CMD) && wr_strb[3] && wr_data[TBL_CMD_GO_BIT];
  wire wr_refused = !wr_mapped || (wr_tbl_shadow && tbl_busy) || (wr_go && !sys_ready);
  wire wr_apply = wr_fire && !wr_refused;
  wire tbl_start = wr_apply && wr_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_wr_ready <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else begin
      axil_wr_ready <= !axil_wr_ready && s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid;
      if (wr_fire) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= wr_refused ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // Configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_port_en        <= RST_PORT_EN[PORT_MASK_W-1:0];
      cfg_port_es        <= RST_PORT_ES[PORT_MASK_W-1:0];
      cfg_port_hold      <= RST_PORT_HOLD[PORT_MASK_W-1:0];
      cfg_port_shuffle   <= RST_PORT_SHUFFLE[PORT_MASK_W-1:0];
      cfg_pcf_to_host    <= RST_HOST_CTRL[HOST_CTRL_PCF_TO_HOST_BIT];
      cfg_switch_mac     <= {RST_SWITCH_MAC_HI[15:0], RST_SWITCH_MAC_LO};
      cfg_rtag_etype     <= RST_RTAG_ETYPE[ETYPE_W-1:0];
      cfg_pcf_etype      <= RST_PCF_ETYPE[ETYPE_W-1:0];
      cfg_rsv_tt         <= RST_RSV_TT[CELL_COUNT_W-1:0];
      cfg_rsv_pcf        <= RST_RSV_PCF[CELL_COUNT_W-1:0];
      cfg_pool_rsv_pcf   <= RST_POOL_RSV_PCF[QPOOL_W-1:0];
      cfg_pool_rsv_race  <= RST_POOL_RSV_RACE[QPOOL_W-1:0];
      cfg_seq_window     <= RST_SEQ_WINDOW[SEQ_W-1:0];
      cfg_seq_resync     <= RST_SEQ_RESYNC[7:0];
      cfg_tb_rate        <= {RST_TB_RATE_HI[RATE_W-33:0], RST_TB_RATE_LO};
      cfg_icycle_len     <= RST_ICYCLE_LEN;
      cfg_cluster_k      <= RST_CLUSTER_K[2:0];
      cfg_tb_corr_offset <= {TIME_W{1'b0}};
      cfg_sc_tt_en       <= RST_SC_CTRL[SC_CTRL_TT_EN_BIT];
      cfg_tb_corr_valid  <= 1'b0;
      cfg_sc_switch_req  <= 1'b0;
      irq_enable         <= RST_IRQ_ENABLE[IRQ_W-1:0];
      for (i = 0; i < ALL_PORTS; i = i + 1) begin
        cfg_flood_mask[i*PORT_MASK_W+:PORT_MASK_W] <= RST_FLOOD_NET[PORT_MASK_W-1:0] &
            ~({{(PORT_MASK_W - 1) {1'b0}}, 1'b1} << i);
      end
      cfg_quota[CLASS_BE*CELL_COUNT_W+:CELL_COUNT_W]  <= RST_QUOTA_BE[CELL_COUNT_W-1:0];
      cfg_quota[CLASS_RC*CELL_COUNT_W+:CELL_COUNT_W]  <= RST_QUOTA_RC[CELL_COUNT_W-1:0];
      cfg_quota[CLASS_TT*CELL_COUNT_W+:CELL_COUNT_W]  <= RST_QUOTA_TT[CELL_COUNT_W-1:0];
      cfg_quota[CLASS_PCF*CELL_COUNT_W+:CELL_COUNT_W] <= RST_QUOTA_PCF[CELL_COUNT_W-1:0];
      for (i = 0; i < ALL_PORTS; i = i + 1) begin
        cfg_qlim_cells[(i*QTYPES+QIDX_PCF)*CELL_COUNT_W+:CELL_COUNT_W] <=
            RST_QLIM_PCF[CELL_COUNT_W-1:0];
        cfg_qlim_cells[(i*QTYPES+QIDX_RACE)*CELL_COUNT_W+:CELL_COUNT_W] <=
            RST_QLIM_RACE[CELL_COUNT_W-1:0];
        cfg_qlim_cells[(i*QTYPES+QIDX_RC)*CELL_COUNT_W+:CELL_COUNT_W] <=
            RST_QLIM_RC[CELL_COUNT_W-1:0];
        cfg_qlim_cells[(i*QTYPES+QIDX_BE)*CELL_COUNT_W+:CELL_COUNT_W] <=
            RST_QLIM_BE[CELL_COUNT_W-1:0];
      end
    end else begin
      cfg_tb_corr_valid <= wr_apply && (wr_addr == REG_TB_CORR_CTRL) && wr_strb[0] &&
          wr_data[TB_CORR_APPLY_BIT];
      cfg_sc_switch_req <= wr_apply && (wr_addr == REG_SC_CTRL) && wr_strb[0] &&
          wr_data[SC_CTRL_SWITCH_BIT];
      if (wr_apply) begin
        case (wr_addr)
          REG_IRQ_ENABLE:
          irq_enable <= (irq_enable & ~wr_mask[IRQ_W-1:0]) | (wr_data[IRQ_W-1:0] & wr_mask[IRQ_W-1:0]);
          REG_PORT_EN:
          cfg_port_en <= (cfg_port_en & ~wr_mask[PORT_MASK_W-1:0]) | (wr_data[PORT_MASK_W-1:0] & wr_mask[PORT_MASK_W-1:0]);
          REG_PORT_ES:
          cfg_port_es <= (cfg_port_es & ~wr_mask[PORT_MASK_W-1:0]) | (wr_data[PORT_MASK_W-1:0] & wr_mask[PORT_MASK_W-1:0]);
          REG_PORT_HOLD:
          cfg_port_hold <= (cfg_port_hold & ~wr_mask[PORT_MASK_W-1:0]) | (wr_data[PORT_MASK_W-1:0] & wr_mask[PORT_MASK_W-1:0]);
          REG_PORT_SHUFFLE:
          cfg_port_shuffle <= (cfg_port_shuffle & ~wr_mask[PORT_MASK_W-1:0]) | (wr_data[PORT_MASK_W-1:0] & wr_mask[PORT_MASK_W-1:0]);
          REG_HOST_CTRL: begin
            if (wr_strb[0]) begin
              cfg_pcf_to_host <= wr_data[HOST_CTRL_PCF_TO_HOST_BIT];
            end
          end
          REG_SWITCH_MAC_LO:
          cfg_switch_mac[31:0] <= (cfg_switch_mac[31:0] & ~wr_mask[31:0]) | (wr_data[31:0] & wr_mask[31:0]);
          REG_SWITCH_MAC_HI:
          cfg_switch_mac[47:32] <= (cfg_switch_mac[47:32] & ~wr_mask[15:0]) | (wr_data[15:0] & wr_mask[15:0]);
          REG_RTAG_ETYPE:
          cfg_rtag_etype <= (cfg_rtag_etype & ~wr_mask[ETYPE_W-1:0]) | (wr_data[ETYPE_W-1:0] & wr_mask[ETYPE_W-1:0]);
          REG_PCF_ETYPE:
          cfg_pcf_etype <= (cfg_pcf_etype & ~wr_mask[ETYPE_W-1:0]) | (wr_data[ETYPE_W-1:0] & wr_mask[ETYPE_W-1:0]);
          REG_RSV_TT:
          cfg_rsv_tt <= (cfg_rsv_tt & ~wr_mask[CELL_COUNT_W-1:0]) | (wr_data[CELL_COUNT_W-1:0] & wr_mask[CELL_COUNT_W-1:0]);
          REG_RSV_PCF:
          cfg_rsv_pcf <= (cfg_rsv_pcf & ~wr_mask[CELL_COUNT_W-1:0]) | (wr_data[CELL_COUNT_W-1:0] & wr_mask[CELL_COUNT_W-1:0]);
          REG_POOL_RSV_PCF:
          cfg_pool_rsv_pcf <= (cfg_pool_rsv_pcf & ~wr_mask[QPOOL_W-1:0]) | (wr_data[QPOOL_W-1:0] & wr_mask[QPOOL_W-1:0]);
          REG_POOL_RSV_RACE:
          cfg_pool_rsv_race <= (cfg_pool_rsv_race & ~wr_mask[QPOOL_W-1:0]) | (wr_data[QPOOL_W-1:0] & wr_mask[QPOOL_W-1:0]);
          REG_TB_RATE_LO:
          cfg_tb_rate[31:0] <= (cfg_tb_rate[31:0] & ~wr_mask[31:0]) | (wr_data[31:0] & wr_mask[31:0]);
          REG_TB_RATE_HI:
          cfg_tb_rate[RATE_W-1:32] <= (cfg_tb_rate[RATE_W-1:32] & ~wr_mask[RATE_W-33:0]) | (wr_data[RATE_W-33:0] & wr_mask[RATE_W-33:0]);
          REG_ICYCLE_LEN:
          cfg_icycle_len <= (cfg_icycle_len & ~wr_mask[31:0]) | (wr_data[31:0] & wr_mask[31:0]);
          REG_CLUSTER_K:
          cfg_cluster_k <= (cfg_cluster_k & ~wr_mask[2:0]) | (wr_data[2:0] & wr_mask[2:0]);
          REG_TB_CORR_LO:
          cfg_tb_corr_offset[31:0] <= (cfg_tb_corr_offset[31:0] & ~wr_mask[31:0]) | (wr_data[31:0] & wr_mask[31:0]);
          REG_TB_CORR_HI:
          cfg_tb_corr_offset[63:32] <= (cfg_tb_corr_offset[63:32] & ~wr_mask[31:0]) | (wr_data[31:0] & wr_mask[31:0]);
          REG_SC_CTRL: begin
            if (wr_strb[0]) begin
              cfg_sc_tt_en <= wr_data[SC_CTRL_TT_EN_BIT];
            end
          end
          REG_SEQ_WINDOW:
          cfg_seq_window <= (cfg_seq_window & ~wr_mask[SEQ_W-1:0]) | (wr_data[SEQ_W-1:0] & wr_mask[SEQ_W-1:0]);
          REG_SEQ_RESYNC:
          cfg_seq_resync <= (cfg_seq_resync & ~wr_mask[7:0]) | (wr_data[7:0] & wr_mask[7:0]);
          default: begin
          end
        endcase
        for (i = 0; i < ALL_PORTS; i = i + 1) begin
          if (wr_addr == slot_addr(REG_FLOOD_MASK_BASE, i[AXIL_ADDR_W-3:0])) begin
            cfg_flood_mask[i*PORT_MASK_W+:PORT_MASK_W] <= (cfg_flood_mask[i*PORT_MASK_W+:PORT_MASK_W] & ~wr_mask[PORT_MASK_W-1:0]) | (wr_data[PORT_MASK_W-1:0] & wr_mask[PORT_MASK_W-1:0]);
          end
        end
        for (i = 0; i < CLASSES; i = i + 1) begin
          if (wr_addr == slot_addr(REG_QUOTA_BASE, i[AXIL_ADDR_W-3:0])) begin
            cfg_quota[i*CELL_COUNT_W+:CELL_COUNT_W] <= (cfg_quota[i*CELL_COUNT_W+:CELL_COUNT_W] & ~wr_mask[CELL_COUNT_W-1:0]) | (wr_data[CELL_COUNT_W-1:0] & wr_mask[CELL_COUNT_W-1:0]);
          end
        end
        for (i = 0; i < QUEUES; i = i + 1) begin
          if (wr_addr == slot_addr(REG_QLIM_BASE, i[AXIL_ADDR_W-3:0])) begin
            cfg_qlim_cells[i*CELL_COUNT_W+:CELL_COUNT_W] <= (cfg_qlim_cells[i*CELL_COUNT_W+:CELL_COUNT_W] & ~wr_mask[CELL_COUNT_W-1:0]) | (wr_data[CELL_COUNT_W-1:0] & wr_mask[CELL_COUNT_W-1:0]);
          end
        end
      end
    end
  end

  // Table command
  wire bus_done = tbl_cls_done | tbl_fwd_done | tbl_tim_done;
  reg [TBL_STATUS_W-1:0] bus_status;
  reg [TBL_DATA_W-1:0] bus_rdata;

  always @(*) begin
    if (tbl_cls_done) begin
      bus_status = tbl_cls_status;
      bus_rdata  = tbl_cls_rdata;
    end else if (tbl_fwd_done) begin
      bus_status = tbl_fwd_status;
      bus_rdata  = tbl_fwd_rdata;
    end else begin
      bus_status = tbl_tim_status;
      bus_rdata  = tbl_tim_rdata;
    end
  end

  wire tbl_bus_end = tbl_wait_bus && (bus_done || (tbl_timer == TBL_TIMEOUT_CYCLES - 1));
  wire tbl_cnt_end = tbl_busy && !tbl_wait_bus && cnt_cmd_done;
  wire tbl_end = tbl_bus_end || tbl_cnt_end;
  wire [TBL_STATUS_W-1:0] tbl_end_status = tbl_cnt_end ? cnt_cmd_status :
      bus_done ? bus_status : TBL_ERROR;
  wire [TBL_DATA_W-1:0] tbl_end_rdata = tbl_cnt_end ? cnt_cmd_rdata : bus_rdata;
  wire tbl_end_loads = ((tbl_req_op == TBL_OP_READ) || (tbl_req_op == TBL_OP_SEARCH)) &&
      (tbl_cnt_end || bus_done);
  wire [TBL_TARGET_W-1:0] go_target = wr_strb[0] ? wr_data[TBL_CMD_TARGET_LSB+:TBL_TARGET_W] :
      tbl_req_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_req_valid  <= 1'b0;
      tbl_req_target <= {TBL_TARGET_W{1'b0}};
      tbl_req_op     <= {TBL_OP_W{1'b0}};
      tbl_req_addr   <= {TBL_ADDR_W{1'b0}};
      tbl_req_wdata  <= {TBL_DATA_W{1'b0}};
      tbl_busy       <= 1'b0;
      tbl_done_flag  <= 1'b0;
      tbl_timeout    <= 1'b0;
      tbl_result     <= TBL_OK;
      tbl_wait_bus   <= 1'b0;
      tbl_timer      <= {TBL_TIMEOUT_W{1'b0}};
      cnt_cmd_valid  <= 1'b0;
    end else begin
      tbl_req_valid <= tbl_start && (go_target != TBL_COUNTER);
      cnt_cmd_valid <= tbl_start && (go_target == TBL_COUNTER);
      if (wr_apply) begin
        for (i = 0; i < TBL_WORDS; i = i + 1) begin
          if (wr_addr == slot_addr(REG_TBL_DATA_BASE, i[AXIL_ADDR_W-3:0])) begin
            tbl_req_wdata[i*32+:32] <= (tbl_req_wdata[i*32+:32] & ~wr_mask[31:0]) | (wr_data[31:0] & wr_mask[31:0]);
          end
        end
        if (wr_addr == REG_TBL_ADDR) begin
          tbl_req_addr <= (tbl_req_addr & ~wr_mask[TBL_ADDR_W-1:0]) | (wr_data[TBL_ADDR_W-1:0] & wr_mask[TBL_ADDR_W-1:0]);
        end
        if ((wr_addr == REG_TBL_CMD) && wr_strb[0]) begin
          tbl_req_target <= wr_data[TBL_CMD_TARGET_LSB+:TBL_TARGET_W];
          tbl_req_op     <= wr_data[TBL_CMD_OP_LSB+:TBL_OP_W];
        end
      end
      if (tbl_start) begin
        tbl_busy      <= 1'b1;
        tbl_done_flag <= 1'b0;
        tbl_timeout   <= 1'b0;
        tbl_wait_bus  <= (go_target != TBL_COUNTER);
        tbl_timer     <= {TBL_TIMEOUT_W{1'b0}};
      end else if (tbl_end) begin
        tbl_busy      <= 1'b0;
        tbl_done_flag <= 1'b1;
        tbl_wait_bus  <= 1'b0;
        tbl_result    <= tbl_end_status;
        tbl_timeout   <= tbl_bus_end && !bus_done;
        if (tbl_end_loads) begin
          tbl_req_wdata <= tbl_end_rdata;
        end
      end else if (tbl_wait_bus) begin
        tbl_timer <= tbl_timer + 1'b1;
      end
    end
  end

  // Counter engine
  als_regs_cnt u_cnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .cev_valid     (cev_valid),
      .cev_data      (cev_data),
      .tx_late_pulse (tx_late_pulse),
      .tx_abort_pulse(tx_abort_pulse),
      .cmd_valid     (cnt_cmd_valid),
      .cmd_write     (tbl_req_op == TBL_OP_WRITE),
      .cmd_number    (tbl_req_addr),
      .cmd_wdata     (tbl_req_wdata),
      .cmd_done      (cnt_cmd_done),
      .cmd_status    (cnt_cmd_status),
      .cmd_rdata     (cnt_cmd_rdata),
      .clear_done    (cnt_clear_done),
      .lost_count    (cnt_lost_count)
  );

  // Error log
  als_regs_elog u_elog (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (sys_ready),
      .eev_valid     (eev_valid),
      .eev_data      (eev_data),
      .tx_late_pulse (tx_late_pulse),
      .time_ns       (tb_cluster_ns),
      .pop           (wr_apply && (wr_addr == REG_ELOG_POP)),
      .overflow_clear(wr_apply && (wr_addr == REG_ELOG_OVERFLOW)),
      .head_valid    (elog_head_valid),
      .head_time     (elog_head_time),
      .head_info     (elog_head_info),
      .entry_count   (elog_count),
      .overflow_count(elog_overflow),
      .write_pulse   (elog_write_pulse),
      .overflow_pulse(elog_overflow_pulse)
  );

  // Readiness, interrupt and lost events
  wire [IRQ_W-1:0] irq_set;
  assign irq_set[IRQ_ELOG_BIT] = elog_write_pulse;
  assign irq_set[IRQ_ELOG_OVF_BIT] = elog_overflow_pulse;
  assign irq_set[IRQ_TBL_DONE_BIT] = tbl_end;
  assign irq_set[IRQ_CNT_LOST_BIT] = (cnt_lost_count != 6'd0);
  wire [32:0] cnt_lost_next = {1'b0, cnt_lost} + {27'd0, cnt_lost_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_ready  <= 1'b0;
      irq        <= 1'b0;
      irq_status <= {IRQ_W{1'b0}};
      cnt_lost   <= 32'd0;
    end else begin
      sys_ready <= (&init_done) & cnt_clear_done;
      irq <= |(irq_status & irq_enable);
      if (wr_apply && (wr_addr == REG_IRQ_STATUS) && wr_strb[0]) begin
        irq_status <= (irq_status & ~wr_data[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      if (wr_apply && (wr_addr == REG_CNT_LOST)) begin
        cnt_lost <= 32'd0;
      end else if (cnt_lost_next[32]) begin
        cnt_lost <= 32'hFFFFFFFF;
      end else begin
        cnt_lost <= cnt_lost_next[31:0];
      end
    end
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_arready <= 1'b0;
      s_axil_rvalid  <= 1'b0;
      s_axil_rresp   <= RESP_OKAY;
      s_axil_rdata   <= 32'd0;
      cluster_ns_hi  <= 32'd0;
    end else begin
      s_axil_arready <= !s_axil_arready && s_axil_arvalid && !s_axil_rvalid;
      if (rd_fire) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
        s_axil_rdata  <= rd_value;
        if (rd_addr == REG_CLUSTER_NS_LO) begin
          cluster_ns_hi <= tb_cluster_ns[63:32];
        end
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
