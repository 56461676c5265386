// Schedule tables: the dispatch and release RAMs of both banks, the list
// descriptors and the table bus. After reset both RAMs are cleared in a
// 4,096-cycle sweep. Later, table reads and writes of the RAMs use the
// cycles in which no visit reads an entry.
module als_sched_table (
    clk,
    rst_n,
    tbl_req_valid,
    tbl_req_target,
    tbl_req_op,
    tbl_req_addr,
    tbl_req_wdata,
    tbl_done,
    tbl_status,
    tbl_rdata,
    sc_bank_active,
    sc_switch_pending,
    bank_used,
    visit_busy,
    ram_d_read,
    ram_d_addr,
    ram_d_rdata,
    ram_r_read,
    ram_r_addr,
    ram_r_rdata,
    desc_base,
    desc_count,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_timing_tables.vh"

  localparam NP = ALL_PORTS;
  localparam ND = 2 * SCH_LISTS;
  localparam EW = SCH_ENTRY_W;
  localparam DW = SCH_D_FIELD_W;
  localparam DA = SCH_DISPATCH_ADDR_W;
  localparam RA = SCH_RELEASE_ADDR_W;
  localparam [5:0] NP6 = NP;
  localparam [DW:0] DISPATCH_SIZE = SCHED_DISPATCH_ENTRIES;
  localparam [DW:0] RELEASE_SIZE = SCHED_RELEASE_ENTRIES;

  input wire clk;
  input wire rst_n;
  input wire tbl_req_valid;
  input wire [2:0] tbl_req_target;
  input wire [2:0] tbl_req_op;
  input wire [15:0] tbl_req_addr;
  input wire [TBL_DATA_W-1:0] tbl_req_wdata;
  output reg tbl_done;
  output reg [1:0] tbl_status;
  output reg [TBL_DATA_W-1:0] tbl_rdata;
  input wire sc_bank_active;
  input wire sc_switch_pending;
  input wire [1:0] bank_used;
  input wire visit_busy;
  input wire ram_d_read;
  input wire [DA:0] ram_d_addr;
  output wire [EW-1:0] ram_d_rdata;
  input wire ram_r_read;
  input wire [RA:0] ram_r_addr;
  output wire [EW-1:0] ram_r_rdata;
  output wire [ND*DW-1:0] desc_base;
  output wire [ND*DW-1:0] desc_count;
  output reg init_done;

  integer i;

  // Descriptors, index {bank, list kind} * NP + port
  reg [DW-1:0] d_base[0:ND-1];
  reg [DW-1:0] d_count[0:ND-1];

  genvar gd;
  generate
    for (gd = 0; gd < ND; gd = gd + 1) begin : g_desc
      assign desc_base[gd*DW+:DW]  = d_base[gd];
      assign desc_count[gd*DW+:DW] = d_count[gd];
    end
  endgenerate

  // Clearing sweep
  reg [DA:0] sweep_addr;
  reg        sweeping;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= {(DA + 1) {1'b0}};
      sweeping   <= 1'b1;
      init_done  <= 1'b0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (&sweep_addr) begin
        sweeping  <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // Request decode
  reg tq_valid;
  reg [2:0] tq_op;
  reg [15:0] tq_addr;
  reg [EW-1:0] tq_wdata;
  reg tq_rd_wait;
  reg tq_rd_kind;
  wire [1:0] tq_kind = tq_addr[SCH_ADDR_KIND_LSB+:SCH_ADDR_KIND_W];
  wire tq_bank = tq_addr[SCH_ADDR_BANK_BIT];
  wire [11:0] tq_index = tq_addr[SCH_ADDR_INDEX_LSB+:SCH_ADDR_INDEX_W];
  wire tq_list_kind = tq_index[SCH_LIST_KIND_BIT];
  wire [PORT_W-1:0] tq_list_port = tq_index[SCH_LIST_PORT_LSB+:PORT_W];
  wire tq_is_read = tq_op == TBL_OP_READ;
  wire tq_is_write = tq_op == TBL_OP_WRITE;
  wire tq_bank_free = tq_bank != sc_bank_active && !sc_switch_pending && !bank_used[tq_bank];
  wire [DW-1:0] tq_new_base = tq_wdata[SCH_D_BASE_LSB+:DW];
  wire [DW-1:0] tq_new_count = tq_wdata[SCH_D_COUNT_LSB+:DW];

  // The checks that depend on the request alone are made as it is taken,
  // so that only the bank state is left between the request register and
  // the RAM enable.
  reg tq_range;
  reg tq_dfit;
  wire [1:0] req_kind = tbl_req_addr[SCH_ADDR_KIND_LSB+:SCH_ADDR_KIND_W];
  wire [11:0] req_index = tbl_req_addr[SCH_ADDR_INDEX_LSB+:SCH_ADDR_INDEX_W];
  wire [PORT_W-1:0] req_list_port = req_index[SCH_LIST_PORT_LSB+:PORT_W];
  wire req_range = !tbl_req_addr[SCH_ADDR_ZERO_BIT] && (
      (req_kind == SCH_KIND_DISPATCH && {1'b0, req_index} < DISPATCH_SIZE) ||
      (req_kind == SCH_KIND_RELEASE && {1'b0, req_index} < RELEASE_SIZE) ||
      (req_kind == SCH_KIND_LIST && req_index[11:5] == 7'd0 && req_list_port < NP));
  wire [DW:0] req_dsum = {1'b0, tbl_req_wdata[SCH_D_BASE_LSB+:DW]} +
      {1'b0, tbl_req_wdata[SCH_D_COUNT_LSB+:DW]};
  wire req_dfit = req_index[SCH_LIST_KIND_BIT] ? req_dsum <= RELEASE_SIZE :
      req_dsum <= DISPATCH_SIZE;
  wire                 tq_ok = (tq_is_read || tq_is_write) && tq_range &&
      (tq_is_read || (tq_bank_free && (tq_kind != SCH_KIND_LIST || tq_dfit)));
  wire [          5:0] tq_d = (tq_bank ? 6'd2 * NP6 : 6'd0) + (tq_list_kind ? NP6 : 6'd0) +
      {2'd0, tq_list_port};

  // Table access to the RAMs only in cycles without a visit read
  wire tq_ram_ok = tq_valid && init_done && tq_ok && !tq_rd_wait;
  wire tbl_ram_d_go = tq_ram_ok && tq_kind == SCH_KIND_DISPATCH && !visit_busy;
  wire tbl_ram_r_go = tq_ram_ok && tq_kind == SCH_KIND_RELEASE && !visit_busy;

  // RAM ports
  wire ram_d_en = sweeping || ram_d_read || tbl_ram_d_go;
  wire ram_d_we = sweeping || (tbl_ram_d_go && tq_is_write);
  wire [         DA:0] ram_d_a = sweeping ? sweep_addr : visit_busy ? ram_d_addr :
      {tq_bank, tq_index[DA-1:0]};
  wire ram_r_en = (sweeping && !sweep_addr[DA]) || ram_r_read || tbl_ram_r_go;
  wire ram_r_we = sweeping || (tbl_ram_r_go && tq_is_write);
  wire [         RA:0] ram_r_a = sweeping ? sweep_addr[RA:0] : visit_busy ? ram_r_addr :
      {tq_bank, tq_index[RA-1:0]};
  wire [EW-1:0] ram_wdata = sweeping ? {EW{1'b0}} : tq_wdata;

  als_ram_sp #(
      .DEPTH (2 * SCHED_DISPATCH_ENTRIES),
      .WIDTH (EW),
      .ADDR_W(DA + 1)
  ) u_ram_dispatch (
      .clk  (clk),
      .en   (ram_d_en),
      .we   (ram_d_we),
      .addr (ram_d_a),
      .wdata(ram_wdata),
      .rdata(ram_d_rdata)
  );

  als_ram_sp #(
      .DEPTH (2 * SCHED_RELEASE_ENTRIES),
      .WIDTH (EW),
      .ADDR_W(RA + 1)
  ) u_ram_release (
      .clk  (clk),
      .en   (ram_r_en),
      .we   (ram_r_we),
      .addr (ram_r_a),
      .wdata(ram_wdata),
      .rdata(ram_r_rdata)
  );

  // Request and answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_valid   <= 1'b0;
      tq_op      <= 3'd0;
      tq_addr    <= 16'd0;
      tq_wdata   <= {EW{1'b0}};
      tq_range   <= 1'b0;
      tq_dfit    <= 1'b0;
      tq_rd_wait <= 1'b0;
      tq_rd_kind <= 1'b0;
      tbl_done   <= 1'b0;
      tbl_status <= TBL_OK;
      tbl_rdata  <= {TBL_DATA_W{1'b0}};
      for (i = 0; i < ND; i = i + 1) begin
        d_base[i]  <= {DW{1'b0}};
        d_count[i] <= {DW{1'b0}};
      end
    end else begin
      tbl_done <= 1'b0;
      if (tbl_req_valid && tbl_req_target == TBL_SCHED && !tq_valid) begin
        tq_valid <= 1'b1;
        tq_op    <= tbl_req_op;
        tq_addr  <= tbl_req_addr;
        tq_wdata <= tbl_req_wdata[EW-1:0];
        tq_range <= req_range;
        tq_dfit  <= req_dfit;
      end
      if (tq_valid && init_done) begin
        if (tq_rd_wait) begin
          tq_rd_wait <= 1'b0;
          tq_valid   <= 1'b0;
          tbl_done   <= 1'b1;
          tbl_status <= TBL_OK;
          tbl_rdata  <= {{(TBL_DATA_W - EW) {1'b0}}, tq_rd_kind ? ram_r_rdata : ram_d_rdata};
        end else if (!tq_ok) begin
          tq_valid   <= 1'b0;
          tbl_done   <= 1'b1;
          tbl_status <= TBL_ERROR;
          tbl_rdata  <= {TBL_DATA_W{1'b0}};
        end else if (tq_kind == SCH_KIND_LIST) begin
          tq_valid   <= 1'b0;
          tbl_done   <= 1'b1;
          tbl_status <= TBL_OK;
          tbl_rdata  <= {TBL_DATA_W{1'b0}};
          if (tq_is_write) begin
            d_base[tq_d]  <= tq_new_base;
            d_count[tq_d] <= tq_new_count;
          end else begin
            // tq_ok holds the port below 11, so tq_d stays below ND
            tbl_rdata[SCH_D_BASE_LSB+:DW]  <= (tq_d < ND) ? d_base[tq_d] : {DW{1'b0}};
            tbl_rdata[SCH_D_COUNT_LSB+:DW] <= (tq_d < ND) ? d_count[tq_d] : {DW{1'b0}};
          end
        end else if (tbl_ram_d_go || tbl_ram_r_go) begin
          if (tq_is_write) begin
            tq_valid   <= 1'b0;
            tbl_done   <= 1'b1;
            tbl_status <= TBL_OK;
            tbl_rdata  <= {TBL_DATA_W{1'b0}};
          end else begin
            tq_rd_wait <= 1'b1;
            tq_rd_kind <= tbl_ram_r_go;
          end
        end
      end
    end
  end

endmodule
