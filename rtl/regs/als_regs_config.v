// Configuration registers: byte-lane writes of every cfg_* register and of
// IRQ_ENABLE, and their read values. The block reports which addresses it
// holds, so the register block can answer SLVERR for the others.
module als_regs_config (
    clk,
    rst_n,
    wr_apply,
    wr_addr,
    wr_data,
    wr_strb,
    rd_addr,
    read_value,
    read_hit,
    write_hit,
    irq_enable,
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
  input wire wr_apply;
  input wire [AXIL_ADDR_W-1:0] wr_addr;
  input wire [AXIL_DATA_W-1:0] wr_data;
  input wire [3:0] wr_strb;
  input wire [AXIL_ADDR_W-1:0] rd_addr;
  output reg [AXIL_DATA_W-1:0] read_value;
  output reg read_hit;
  output reg write_hit;
  output reg [IRQ_W-1:0] irq_enable;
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

  localparam CLASSES = 4;
  localparam integer QUEUE_INDEX_PCF = {30'd0, QTYPE_PCF};
  localparam integer QUEUE_INDEX_RACE = {30'd0, QTYPE_RACE};
  localparam integer QUEUE_INDEX_RC = {30'd0, QTYPE_RC};
  localparam integer QUEUE_INDEX_BE = {30'd0, QTYPE_BE};

  integer i;

  function [AXIL_ADDR_W-1:0] slot_addr;
    input [AXIL_ADDR_W-1:0] base;
    input [AXIL_ADDR_W-3:0] index;
    begin
      slot_addr = base + {index, 2'b00};
    end
  endfunction

  wire [31:0] wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  // Read values
  always @(*) begin
    read_value = 32'd0;
    read_hit   = 1'b1;
    case (rd_addr)
      REG_IRQ_ENABLE: read_value[IRQ_W-1:0] = irq_enable;
      REG_PORT_EN: read_value[PORT_MASK_W-1:0] = cfg_port_en;
      REG_PORT_ES: read_value[PORT_MASK_W-1:0] = cfg_port_es;
      REG_PORT_HOLD: read_value[PORT_MASK_W-1:0] = cfg_port_hold;
      REG_PORT_SHUFFLE: read_value[PORT_MASK_W-1:0] = cfg_port_shuffle;
      REG_HOST_CTRL: read_value[HOST_CTRL_PCF_TO_HOST_BIT] = cfg_pcf_to_host;
      REG_SWITCH_MAC_LO: read_value = cfg_switch_mac[31:0];
      REG_SWITCH_MAC_HI: read_value[15:0] = cfg_switch_mac[47:32];
      REG_RTAG_ETYPE: read_value[ETYPE_W-1:0] = cfg_rtag_etype;
      REG_PCF_ETYPE: read_value[ETYPE_W-1:0] = cfg_pcf_etype;
      REG_RSV_TT: read_value[CELL_COUNT_W-1:0] = cfg_rsv_tt;
      REG_RSV_PCF: read_value[CELL_COUNT_W-1:0] = cfg_rsv_pcf;
      REG_POOL_RSV_PCF: read_value[QPOOL_W-1:0] = cfg_pool_rsv_pcf;
      REG_POOL_RSV_RACE: read_value[QPOOL_W-1:0] = cfg_pool_rsv_race;
      REG_TB_RATE_LO: read_value = cfg_tb_rate[31:0];
      REG_TB_RATE_HI: read_value[RATE_W-33:0] = cfg_tb_rate[RATE_W-1:32];
      REG_ICYCLE_LEN: read_value = cfg_icycle_len;
      REG_CLUSTER_K: read_value[2:0] = cfg_cluster_k;
      REG_TB_CORR_LO: read_value = cfg_tb_corr_offset[31:0];
      REG_TB_CORR_HI: read_value = cfg_tb_corr_offset[63:32];
      REG_TB_CORR_CTRL: read_value = 32'd0;
      REG_SC_CTRL: read_value[SC_CTRL_TT_EN_BIT] = cfg_sc_tt_en;
      REG_SEQ_WINDOW: read_value[SEQ_W-1:0] = cfg_seq_window;
      REG_SEQ_RESYNC: read_value[7:0] = cfg_seq_resync;
      default: begin
        read_hit = 1'b0;
        for (i = 0; i < ALL_PORTS; i = i + 1) begin
          if (rd_addr == slot_addr(REG_FLOOD_MASK_BASE, i[AXIL_ADDR_W-3:0])) begin
            read_value[PORT_MASK_W-1:0] = cfg_flood_mask[i*PORT_MASK_W+:PORT_MASK_W];
            read_hit = 1'b1;
          end
        end
        for (i = 0; i < CLASSES; i = i + 1) begin
          if (rd_addr == slot_addr(REG_QUOTA_BASE, i[AXIL_ADDR_W-3:0])) begin
            read_value[CELL_COUNT_W-1:0] = cfg_quota[i*CELL_COUNT_W+:CELL_COUNT_W];
            read_hit = 1'b1;
          end
        end
        for (i = 0; i < QUEUES; i = i + 1) begin
          if (rd_addr == slot_addr(REG_QLIM_BASE, i[AXIL_ADDR_W-3:0])) begin
            read_value[CELL_COUNT_W-1:0] = cfg_qlim_cells[i*CELL_COUNT_W+:CELL_COUNT_W];
            read_hit = 1'b1;
          end
        end
      end
    endcase
  end

  // Write decode
  always @(*) begin
    case (wr_addr)
      REG_IRQ_ENABLE, REG_PORT_EN, REG_PORT_ES, REG_PORT_HOLD, REG_PORT_SHUFFLE, REG_HOST_CTRL,
          REG_SWITCH_MAC_LO, REG_SWITCH_MAC_HI, REG_RTAG_ETYPE, REG_PCF_ETYPE, REG_RSV_TT,
          REG_RSV_PCF, REG_POOL_RSV_PCF, REG_POOL_RSV_RACE, REG_TB_RATE_LO, REG_TB_RATE_HI,
          REG_ICYCLE_LEN, REG_CLUSTER_K, REG_TB_CORR_LO, REG_TB_CORR_HI, REG_TB_CORR_CTRL,
          REG_SC_CTRL, REG_SEQ_WINDOW, REG_SEQ_RESYNC:
      write_hit = 1'b1;
      default:
      write_hit = ((wr_addr >= REG_FLOOD_MASK_BASE) && (wr_addr < REG_FLOOD_MASK_BASE + 4 * ALL_PORTS)) ||
          ((wr_addr >= REG_QUOTA_BASE) && (wr_addr < REG_QUOTA_BASE + 4 * CLASSES)) ||
          ((wr_addr >= REG_QLIM_BASE) && (wr_addr < REG_QLIM_BASE + 4 * QUEUES));
    endcase
  end

  // Registers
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
        cfg_qlim_cells[(i*QTYPES+QUEUE_INDEX_PCF)*CELL_COUNT_W+:CELL_COUNT_W] <=
            RST_QLIM_PCF[CELL_COUNT_W-1:0];
        cfg_qlim_cells[(i*QTYPES+QUEUE_INDEX_RACE)*CELL_COUNT_W+:CELL_COUNT_W] <=
            RST_QLIM_RACE[CELL_COUNT_W-1:0];
        cfg_qlim_cells[(i*QTYPES+QUEUE_INDEX_RC)*CELL_COUNT_W+:CELL_COUNT_W] <=
            RST_QLIM_RC[CELL_COUNT_W-1:0];
        cfg_qlim_cells[(i*QTYPES+QUEUE_INDEX_BE)*CELL_COUNT_W+:CELL_COUNT_W] <=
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

endmodule
