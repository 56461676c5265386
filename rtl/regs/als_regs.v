// Register block: AXI4-Lite slave over the configuration and status
// registers, the table command that drives the table bus or the counter
// engine, the error log and the interrupt. The slave takes one write and
// one read at a time and answers two cycles after the address; its ready
// signals stay low in reset. Addresses 0x800 to 0x8FF are passed to the
// synchronization unit. sys_ready rises once every table owner and the
// counter RAM are clear.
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
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_req_wdata,
    table_cls_done,
    table_cls_status,
    table_cls_rdata,
    table_fwd_done,
    table_fwd_status,
    table_fwd_rdata,
    table_timing_done,
    table_timing_status,
    table_timing_rdata,
    table_sync_done,
    table_sync_status,
    table_sync_rdata,
    counter_event_valid,
    counter_event_data,
    fwd_counter_event_lost,
    error_event_valid,
    error_event_data,
    tx_late_pulse,
    tx_abort_pulse,
    rx_drop_pulse,
    sync_reg_wr_valid,
    sync_reg_wr_addr,
    sync_reg_wr_data,
    sync_reg_wr_strb,
    sync_reg_wr_error,
    sync_reg_rd_valid,
    sync_reg_rd_addr,
    sync_reg_rd_data,
    sync_reg_rd_error,
    sync_state_pulse,
    tb_corr_refused_valid,
    tb_corr_refused_source,
    init_done,
    status_free_cells,
    status_class_cells,
    status_pool_free,
    tb_cluster_ns,
    tb_cycle_num,
    schedule_bank_active,
    schedule_switch_pending,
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

  output wire table_req_valid;
  output wire [TBL_TARGET_W-1:0] table_req_target;
  output wire [TBL_OP_W-1:0] table_req_op;
  output wire [TBL_ADDR_W-1:0] table_req_addr;
  output wire [TBL_DATA_W-1:0] table_req_wdata;
  input wire table_cls_done;
  input wire [TBL_STATUS_W-1:0] table_cls_status;
  input wire [TBL_DATA_W-1:0] table_cls_rdata;
  input wire table_fwd_done;
  input wire [TBL_STATUS_W-1:0] table_fwd_status;
  input wire [TBL_DATA_W-1:0] table_fwd_rdata;
  input wire table_timing_done;
  input wire [TBL_STATUS_W-1:0] table_timing_status;
  input wire [TBL_DATA_W-1:0] table_timing_rdata;
  input wire table_sync_done;
  input wire [TBL_STATUS_W-1:0] table_sync_status;
  input wire [TBL_DATA_W-1:0] table_sync_rdata;

  input wire [CEV_STREAMS-1:0] counter_event_valid;
  input wire [CEV_STREAMS*CEV_W-1:0] counter_event_data;
  input wire [CEV_LOST_W-1:0] fwd_counter_event_lost;
  input wire [EEV_STREAMS-1:0] error_event_valid;
  input wire [EEV_STREAMS*EEV_W-1:0] error_event_data;
  input wire [NET_PORTS-1:0] tx_late_pulse;
  input wire [NET_PORTS-1:0] tx_abort_pulse;
  input wire [NET_PORTS-1:0] rx_drop_pulse;
  output wire sync_reg_wr_valid;
  output wire [SYNC_REG_ADDR_W-1:0] sync_reg_wr_addr;
  output wire [AXIL_DATA_W-1:0] sync_reg_wr_data;
  output wire [3:0] sync_reg_wr_strb;
  input wire sync_reg_wr_error;
  output wire sync_reg_rd_valid;
  output wire [SYNC_REG_ADDR_W-1:0] sync_reg_rd_addr;
  input wire [AXIL_DATA_W-1:0] sync_reg_rd_data;
  input wire sync_reg_rd_error;
  input wire sync_state_pulse;
  input wire tb_corr_refused_valid;
  input wire tb_corr_refused_source;
  input wire [2:0] init_done;

  input wire [CELL_COUNT_W-1:0] status_free_cells;
  input wire [4*CELL_COUNT_W-1:0] status_class_cells;
  input wire [QPOOL_W:0] status_pool_free;
  input wire [FULL_NS_W-1:0] tb_cluster_ns;
  input wire [ICYCLE_W-1:0] tb_cycle_num;
  input wire schedule_bank_active;
  input wire schedule_switch_pending;

  output wire [PORT_MASK_W-1:0] cfg_port_en;
  output wire [PORT_MASK_W-1:0] cfg_port_es;
  output wire [PORT_MASK_W-1:0] cfg_port_hold;
  output wire [PORT_MASK_W-1:0] cfg_port_shuffle;
  output wire [ALL_PORTS*PORT_MASK_W-1:0] cfg_flood_mask;
  output wire [MAC_W-1:0] cfg_switch_mac;
  output wire [ETYPE_W-1:0] cfg_rtag_etype;
  output wire [ETYPE_W-1:0] cfg_pcf_etype;
  output wire cfg_pcf_to_host;
  output wire [4*CELL_COUNT_W-1:0] cfg_quota;
  output wire [CELL_COUNT_W-1:0] cfg_rsv_tt;
  output wire [CELL_COUNT_W-1:0] cfg_rsv_pcf;
  output wire [QPOOL_W-1:0] cfg_pool_rsv_pcf;
  output wire [QPOOL_W-1:0] cfg_pool_rsv_race;
  output wire [QUEUES*CELL_COUNT_W-1:0] cfg_qlim_cells;
  output wire [SEQ_W-1:0] cfg_seq_window;
  output wire [7:0] cfg_seq_resync;
  output wire [RATE_W-1:0] cfg_tb_rate;
  output wire [31:0] cfg_icycle_len;
  output wire [2:0] cfg_cluster_k;
  output wire cfg_tb_corr_valid;
  output wire [TIME_W-1:0] cfg_tb_corr_offset;
  output wire cfg_sc_switch_req;
  output wire cfg_sc_tt_en;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam CLASSES = 4;
  localparam TBL_WORDS = TBL_DATA_W / AXIL_DATA_W;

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

  assign s_axil_awready = axil_wr_ready;
  assign s_axil_wready  = axil_wr_ready;

  // Read channel
  wire rd_fire = s_axil_arready & s_axil_arvalid;
  wire [AXIL_ADDR_W-1:0] rd_addr = {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};

  // The read mux works from the address of the cycle before the accept,
  // which the master holds from then on, because the address port with its
  // input delay ahead of the whole mux missed the clock in the whole top.
  reg [AXIL_ADDR_W-1:2] rd_addr_held;
  wire [AXIL_ADDR_W-1:0] rd_addr_q = {rd_addr_held, 2'b00};
  wire rd_is_sync_q = (rd_addr_q[AXIL_ADDR_W-1:SYNC_REG_ADDR_W] ==
                       REG_SYNC_BASE[AXIL_ADDR_W-1:SYNC_REG_ADDR_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_addr_held <= {(AXIL_ADDR_W - 2) {1'b0}};
    end else if (!s_axil_arready) begin
      rd_addr_held <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  // Synchronization registers
  // A read of the unit is issued in the cycle before its address is
  // accepted, because the unit answers one cycle later and the response
  // must still follow the address by two cycles.
  wire wr_is_sync = (wr_addr[AXIL_ADDR_W-1:SYNC_REG_ADDR_W] ==
                     REG_SYNC_BASE[AXIL_ADDR_W-1:SYNC_REG_ADDR_W]);
  wire rd_is_sync = (rd_addr[AXIL_ADDR_W-1:SYNC_REG_ADDR_W] ==
                     REG_SYNC_BASE[AXIL_ADDR_W-1:SYNC_REG_ADDR_W]);

  assign sync_reg_wr_valid = wr_fire & wr_is_sync;
  assign sync_reg_wr_addr  = wr_addr[SYNC_REG_ADDR_W-1:0];
  assign sync_reg_wr_data  = wr_data;
  assign sync_reg_wr_strb  = wr_strb;
  assign sync_reg_rd_valid = !s_axil_arready && s_axil_arvalid && !s_axil_rvalid && rd_is_sync;
  assign sync_reg_rd_addr  = rd_addr[SYNC_REG_ADDR_W-1:0];

  // Every register is a word and every access is allowed, so the protection
  // bits and the byte offset of the address are not decoded
  wire unused_ok = &{1'b0, s_axil_awprot, s_axil_awaddr[1:0], s_axil_arprot, s_axil_araddr[1:0]};

  // Table command state
  wire table_busy;
  wire table_done_flag;
  wire table_timeout;
  wire [TBL_STATUS_W-1:0] table_result;
  wire table_end;
  wire counter_command_valid;
  wire counter_command_done;
  wire [TBL_STATUS_W-1:0] counter_command_status;
  wire [TBL_DATA_W-1:0] counter_command_rdata;
  wire counter_clear_done;
  wire [5:0] counter_lost_count;

  // Status and interrupt state
  reg [IRQ_W-1:0] irq_status;
  wire [IRQ_W-1:0] irq_enable;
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
  wire [31:0] config_read_value;
  wire config_read_hit;
  wire config_write_hit;
  reg [31:0] rd_value;
  reg rd_mapped;
  integer n;

  always @(*) begin
    begin
      rd_value  = 32'd0;
      rd_mapped = 1'b1;
      case (rd_addr_q)
        REG_ID: rd_value = RST_ID;
        REG_SYS_STATUS: begin
          rd_value[SYS_STATUS_READY_BIT] = sys_ready;
          rd_value[SYS_STATUS_CNT_CLEAR_BIT] = counter_clear_done;
          rd_value[SYS_STATUS_INIT_LSB+:SYS_STATUS_INIT_W] = init_done;
        end
        REG_IRQ_STATUS: rd_value[IRQ_W-1:0] = irq_status;
        REG_CNT_LOST: rd_value = cnt_lost;
        REG_SC_STATUS: begin
          rd_value[SC_STATUS_BANK_BIT] = schedule_bank_active;
          rd_value[SC_STATUS_PENDING_BIT] = schedule_switch_pending;
        end
        REG_FREE_CELLS: rd_value[CELL_COUNT_W-1:0] = status_free_cells;
        REG_POOL_FREE: rd_value[QPOOL_W:0] = status_pool_free;
        REG_CLUSTER_NS_LO: rd_value = tb_cluster_ns[31:0];
        REG_CLUSTER_NS_HI: rd_value = cluster_ns_hi;
        REG_ICYCLE_NUM: rd_value = tb_cycle_num;
        REG_TBL_ADDR: rd_value[TBL_ADDR_W-1:0] = table_req_addr;
        REG_TBL_CMD: begin
          rd_value[TBL_CMD_TARGET_LSB+:TBL_TARGET_W] = table_req_target;
          rd_value[TBL_CMD_OP_LSB+:TBL_OP_W] = table_req_op;
          rd_value[TBL_CMD_GO_BIT] = table_busy;
        end
        REG_TBL_STATUS: begin
          rd_value[TBL_STATUS_BUSY_BIT] = table_busy;
          rd_value[TBL_STATUS_DONE_BIT] = table_done_flag;
          rd_value[TBL_STATUS_RESULT_LSB+:TBL_STATUS_W] = table_result;
          rd_value[TBL_STATUS_TIMEOUT_BIT] = table_timeout;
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
          rd_value  = config_read_value;
          rd_mapped = config_read_hit;
          for (n = 0; n < CLASSES; n = n + 1) begin
            if (rd_addr_q == slot_addr(REG_CLASS_CELLS_BASE, n[AXIL_ADDR_W-3:0])) begin
              rd_value[CELL_COUNT_W-1:0] = status_class_cells[n*CELL_COUNT_W+:CELL_COUNT_W];
              rd_mapped = 1'b1;
            end
          end
          for (n = 0; n < TBL_WORDS; n = n + 1) begin
            if (rd_addr_q == slot_addr(REG_TBL_DATA_BASE, n[AXIL_ADDR_W-3:0])) begin
              rd_value  = table_req_wdata[n*32+:32];
              rd_mapped = 1'b1;
            end
          end
        end
      endcase
    end
  end


  // Address decode
  wire wr_is_tbl_data = (wr_addr >= REG_TBL_DATA_BASE) &&
      (wr_addr < REG_TBL_DATA_BASE + 4 * TBL_WORDS);
  wire wr_is_class = (wr_addr >= REG_CLASS_CELLS_BASE) &&
      (wr_addr < REG_CLASS_CELLS_BASE + 4 * CLASSES);
  reg wr_mapped;

  always @(*) begin
    case (wr_addr)
      REG_ID, REG_SYS_STATUS, REG_IRQ_STATUS, REG_CNT_LOST, REG_SC_STATUS, REG_FREE_CELLS,
          REG_POOL_FREE, REG_CLUSTER_NS_LO, REG_CLUSTER_NS_HI, REG_ICYCLE_NUM, REG_TBL_ADDR,
          REG_TBL_CMD, REG_TBL_STATUS, REG_ELOG_STATUS, REG_ELOG_TIME_LO, REG_ELOG_TIME_HI,
          REG_ELOG_INFO, REG_ELOG_POP, REG_ELOG_OVERFLOW:
      wr_mapped = 1'b1;
      default: wr_mapped = config_write_hit | wr_is_tbl_data | wr_is_class | wr_is_sync;
    endcase
  end

  // Table shadow writes are refused while a command runs
  wire wr_tbl_shadow = wr_is_tbl_data || (wr_addr == REG_TBL_ADDR) || (wr_addr == REG_TBL_CMD);
  wire wr_go = (wr_addr == REG_TBL_CMD) && wr_strb[3] && wr_data[TBL_CMD_GO_BIT];
  wire wr_refused = !wr_mapped || (wr_tbl_shadow && table_busy) || (wr_go && !sys_ready) ||
      (wr_is_sync && sync_reg_wr_error);
  wire wr_apply = wr_fire && !wr_refused;
  wire table_start = wr_apply && wr_go;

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
  als_regs_config u_config (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_apply          (wr_apply),
      .wr_addr           (wr_addr),
      .wr_data           (wr_data),
      .wr_strb           (wr_strb),
      .rd_addr           (rd_addr_q),
      .read_value        (config_read_value),
      .read_hit          (config_read_hit),
      .write_hit         (config_write_hit),
      .irq_enable        (irq_enable),
      .cfg_port_en       (cfg_port_en),
      .cfg_port_es       (cfg_port_es),
      .cfg_port_hold     (cfg_port_hold),
      .cfg_port_shuffle  (cfg_port_shuffle),
      .cfg_flood_mask    (cfg_flood_mask),
      .cfg_switch_mac    (cfg_switch_mac),
      .cfg_rtag_etype    (cfg_rtag_etype),
      .cfg_pcf_etype     (cfg_pcf_etype),
      .cfg_pcf_to_host   (cfg_pcf_to_host),
      .cfg_quota         (cfg_quota),
      .cfg_rsv_tt        (cfg_rsv_tt),
      .cfg_rsv_pcf       (cfg_rsv_pcf),
      .cfg_pool_rsv_pcf  (cfg_pool_rsv_pcf),
      .cfg_pool_rsv_race (cfg_pool_rsv_race),
      .cfg_qlim_cells    (cfg_qlim_cells),
      .cfg_seq_window    (cfg_seq_window),
      .cfg_seq_resync    (cfg_seq_resync),
      .cfg_tb_rate       (cfg_tb_rate),
      .cfg_icycle_len    (cfg_icycle_len),
      .cfg_cluster_k     (cfg_cluster_k),
      .cfg_tb_corr_valid (cfg_tb_corr_valid),
      .cfg_tb_corr_offset(cfg_tb_corr_offset),
      .cfg_sc_switch_req (cfg_sc_switch_req),
      .cfg_sc_tt_en      (cfg_sc_tt_en)
  );

  // Table command
  als_regs_table u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_apply           (wr_apply),
      .wr_addr            (wr_addr),
      .wr_data            (wr_data),
      .wr_strb            (wr_strb),
      .table_start        (table_start),
      .table_req_valid    (table_req_valid),
      .table_req_target   (table_req_target),
      .table_req_op       (table_req_op),
      .table_req_addr     (table_req_addr),
      .table_req_wdata    (table_req_wdata),
      .table_cls_done     (table_cls_done),
      .table_cls_status   (table_cls_status),
      .table_cls_rdata    (table_cls_rdata),
      .table_fwd_done     (table_fwd_done),
      .table_fwd_status   (table_fwd_status),
      .table_fwd_rdata    (table_fwd_rdata),
      .table_timing_done  (table_timing_done),
      .table_timing_status(table_timing_status),
      .table_timing_rdata (table_timing_rdata),
      .table_sync_done    (table_sync_done),
      .table_sync_status  (table_sync_status),
      .table_sync_rdata   (table_sync_rdata),
      .counter_valid      (counter_command_valid),
      .counter_done       (counter_command_done),
      .counter_status     (counter_command_status),
      .counter_rdata      (counter_command_rdata),
      .table_busy         (table_busy),
      .table_done_flag    (table_done_flag),
      .table_timeout      (table_timeout),
      .table_result       (table_result),
      .table_end          (table_end)
  );

  // Counter engine
  als_regs_counters u_counters (
      .clk                (clk),
      .rst_n              (rst_n),
      .counter_event_valid(counter_event_valid),
      .counter_event_data (counter_event_data),
      .tx_late_pulse      (tx_late_pulse),
      .tx_abort_pulse     (tx_abort_pulse),
      .rx_drop_pulse      (rx_drop_pulse),
      .command_valid      (counter_command_valid),
      .command_write      (table_req_op == TBL_OP_WRITE),
      .command_number     (table_req_addr),
      .command_wdata      (table_req_wdata),
      .command_done       (counter_command_done),
      .command_status     (counter_command_status),
      .command_rdata      (counter_command_rdata),
      .clear_done         (counter_clear_done),
      .lost_count         (counter_lost_count)
  );

  // Error log; the pop is registered to keep the address decode away from
  // the log's read side
  reg elog_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elog_pop <= 1'b0;
    end else begin
      elog_pop <= wr_apply && (wr_addr == REG_ELOG_POP);
    end
  end

  als_regs_error_log u_error_log (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (sys_ready),
      .error_event_valid  (error_event_valid),
      .error_event_data   (error_event_data),
      .tx_late_pulse      (tx_late_pulse),
      .corr_refused_valid (tb_corr_refused_valid),
      .corr_refused_source(tb_corr_refused_source),
      .time_ns            (tb_cluster_ns),
      .pop                (elog_pop),
      .overflow_clear     (wr_apply && (wr_addr == REG_ELOG_OVERFLOW)),
      .head_valid         (elog_head_valid),
      .head_time          (elog_head_time),
      .head_info          (elog_head_info),
      .entry_count        (elog_count),
      .overflow_count     (elog_overflow),
      .write_pulse        (elog_write_pulse),
      .overflow_pulse     (elog_overflow_pulse)
  );

  // Readiness, interrupt and lost events
  // The engine's and the commit stage's lost events are summed in a
  // register first, so the 32-bit add of CNT_LOST keeps two operands.
  reg [6:0] lost_events;

  wire [IRQ_W-1:0] irq_set;
  assign irq_set[IRQ_ELOG_BIT] = elog_write_pulse;
  assign irq_set[IRQ_ELOG_OVF_BIT] = elog_overflow_pulse;
  assign irq_set[IRQ_TBL_DONE_BIT] = table_end;
  assign irq_set[IRQ_CNT_LOST_BIT] = (lost_events != 7'd0);
  assign irq_set[IRQ_SYNC_STATE_BIT] = sync_state_pulse;
  assign irq_set[IRQ_CORR_REFUSED_BIT] = tb_corr_refused_valid;
  wire [32:0] cnt_lost_sum = {1'b0, cnt_lost} + {26'd0, lost_events};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_ready   <= 1'b0;
      irq         <= 1'b0;
      irq_status  <= {IRQ_W{1'b0}};
      cnt_lost    <= 32'd0;
      lost_events <= 7'd0;
    end else begin
      lost_events <= {1'b0, counter_lost_count} + {{(7 - CEV_LOST_W) {1'b0}}, fwd_counter_event_lost};
      sys_ready <= (&init_done) & counter_clear_done;
      irq <= |(irq_status & irq_enable);
      if (wr_apply && (wr_addr == REG_IRQ_STATUS) && wr_strb[0]) begin
        irq_status <= (irq_status & ~wr_data[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      if (wr_apply && (wr_addr == REG_CNT_LOST)) begin
        cnt_lost <= 32'd0;
      end else if (cnt_lost_sum[32]) begin
        cnt_lost <= 32'hFFFFFFFF;
      end else begin
        cnt_lost <= cnt_lost_sum[31:0];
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
        if (rd_is_sync_q) begin
          s_axil_rresp <= sync_reg_rd_error ? RESP_SLVERR : RESP_OKAY;
          s_axil_rdata <= sync_reg_rd_data;
        end else begin
          s_axil_rresp <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
          s_axil_rdata <= rd_value;
        end
        if (rd_addr_q == REG_CLUSTER_NS_LO) begin
          cluster_ns_hi <= tb_cluster_ns[63:32];
        end
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
