// Buffer manager: the shared frame buffer of 2,048 cells (4,096 words of
// 256 bits in sixteen single-port macros), its arbiter, the cell link
// table, the allocator and the frame table. One access is granted per
// cycle; a read returns its word RD_LATENCY cycles after its grant, and a
// read of a cell's second word also returns the cell's link.
module als_bm (
    clk,
    rst_n,
    wr_req,
    wr_addr,
    wr_data,
    wr_tier,
    wr_link_en,
    wr_link_prev,
    wr_gnt,
    acc_req,
    acc_op,
    acc_aclass,
    acc_n,
    acc_head,
    acc_tail,
    acc_done,
    acc_result,
    acc_cell,
    cfg_quota,
    cfg_rsv_tt,
    cfg_rsv_pcf,
    ref_valid,
    ref_ready,
    ref_data,
    rf_rel_valid,
    rf_rel_ready,
    rf_rel_data,
    rd_req,
    rd_cell,
    rd_half,
    rd_first,
    rd_race,
    rd_gnt,
    rd_valid,
    rd_port,
    rd_resp_half,
    rd_data,
    rd_next,
    eg_rel_valid,
    eg_rel_ready,
    eg_rel_data,
    sts_free_cells,
    sts_class_cells,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_bufsys.vh"

  localparam RD_LATENCY = 3;
  localparam BANKS = 16;
  localparam BANK_W = 4;
  localparam ROW_W = 8;
  localparam BANK_ROWS = 256;

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] wr_req;
  input wire [ALL_PORTS*BUF_ADDR_W-1:0] wr_addr;
  input wire [ALL_PORTS*BUF_WORD_W-1:0] wr_data;
  input wire [ALL_PORTS*WR_TIER_W-1:0] wr_tier;
  input wire [ALL_PORTS-1:0] wr_link_en;
  input wire [ALL_PORTS*CELL_W-1:0] wr_link_prev;
  output wire [ALL_PORTS-1:0] wr_gnt;
  input wire [ALL_PORTS-1:0] acc_req;
  input wire [ALL_PORTS*ACC_OP_W-1:0] acc_op;
  input wire [ALL_PORTS*ACLASS_W-1:0] acc_aclass;
  input wire [ALL_PORTS*FRAME_CELLS_W-1:0] acc_n;
  input wire [ALL_PORTS*CELL_W-1:0] acc_head;
  input wire [ALL_PORTS*CELL_W-1:0] acc_tail;
  output wire [ALL_PORTS-1:0] acc_done;
  output wire [ACC_RES_W-1:0] acc_result;
  output wire [CELL_W-1:0] acc_cell;
  input wire [4*CELL_COUNT_W-1:0] cfg_quota;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_tt;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_pcf;
  input wire ref_valid;
  output wire ref_ready;
  input wire [REF_W-1:0] ref_data;
  input wire rf_rel_valid;
  output wire rf_rel_ready;
  input wire [REL_W-1:0] rf_rel_data;
  input wire [ALL_PORTS-1:0] rd_req;
  input wire [ALL_PORTS*CELL_W-1:0] rd_cell;
  input wire [ALL_PORTS-1:0] rd_half;
  input wire [ALL_PORTS-1:0] rd_first;
  input wire [ALL_PORTS-1:0] rd_race;
  output wire [ALL_PORTS-1:0] rd_gnt;
  output reg rd_valid;
  output reg [PORT_W-1:0] rd_port;
  output reg rd_resp_half;
  output reg [BUF_WORD_W-1:0] rd_data;
  output reg [CELL_W-1:0] rd_next;
  input wire eg_rel_valid;
  output wire eg_rel_ready;
  input wire [REL_W-1:0] eg_rel_data;
  output wire [CELL_COUNT_W-1:0] sts_free_cells;
  output wire [4*CELL_COUNT_W-1:0] sts_class_cells;
  output reg init_done;

  genvar gi;

  // Arbiter
  wire gnt_valid;
  wire gnt_read;
  wire [PORT_W-1:0] gnt_port;
  wire link_block;

  als_bm_arb u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_req    (wr_req),
      .wr_tier   (wr_tier),
      .wr_link_en(wr_link_en),
      .rd_req    (rd_req),
      .rd_first  (rd_first),
      .rd_race   (rd_race),
      .link_block(link_block),
      .wr_gnt    (wr_gnt),
      .rd_gnt    (rd_gnt),
      .gnt_valid (gnt_valid),
      .gnt_read  (gnt_read),
      .gnt_port  (gnt_port)
  );

  // Access stage: the granted request is registered and drives the RAMs
  reg acc1_valid;
  reg acc1_read;
  reg [PORT_W-1:0] acc1_port;
  reg [BUF_ADDR_W-1:0] acc1_addr;
  reg [BUF_WORD_W-1:0] acc1_wdata;
  reg acc1_link_wr;
  reg [CELL_W-1:0] acc1_link_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc1_valid <= 1'b0;
      acc1_read <= 1'b0;
      acc1_port <= {PORT_W{1'b0}};
      acc1_addr <= {BUF_ADDR_W{1'b0}};
      acc1_link_wr <= 1'b0;
      acc1_link_prev <= {CELL_W{1'b0}};
    end else begin
      acc1_valid <= gnt_valid;
      acc1_read <= gnt_read;
      acc1_port <= gnt_port;
      acc1_link_wr <= gnt_valid && !gnt_read && wr_link_en[gnt_port];
      acc1_link_prev <= wr_link_prev[gnt_port*CELL_W+:CELL_W];
      if (gnt_read) begin
        acc1_addr <= {rd_cell[gnt_port*CELL_W+:CELL_W], rd_half[gnt_port]};
      end else begin
        acc1_addr <= wr_addr[gnt_port*BUF_ADDR_W+:BUF_ADDR_W];
      end
    end
  end

  // Write data needs no reset
  always @(posedge clk) begin
    acc1_wdata <= wr_data[gnt_port*BUF_WORD_W+:BUF_WORD_W];
  end

  wire [BANK_W-1:0] acc1_bank = acc1_addr[BUF_ADDR_W-1-:BANK_W];
  wire [ROW_W-1:0] acc1_row = acc1_addr[ROW_W-1:0];
  wire acc1_link_rd = acc1_valid && acc1_read && acc1_addr[0];

  // Frame buffer banks
  wire [BUF_WORD_W-1:0] bank_rdata[0:BANKS-1];
  generate
    for (gi = 0; gi < BANKS; gi = gi + 1) begin : g_bank
      als_ram_sp #(
          .DEPTH (BANK_ROWS),
          .WIDTH (BUF_WORD_W),
          .ADDR_W(ROW_W)
      ) u_bank (
          .clk  (clk),
          .en   (acc1_valid && (acc1_bank == gi)),
          .we   (!acc1_read),
          .addr (acc1_row),
          .wdata(acc1_wdata),
          .rdata(bank_rdata[gi])
      );
    end
  endgenerate

  // Cell link table, shared by chaining writes, splices, free-list pops
  // and the link returned with a cell's second word
  wire pop_rd_en;
  wire [CELL_W-1:0] pop_rd_addr;
  wire splice_wr_en;
  wire [CELL_W-1:0] splice_wr_addr;
  wire [CELL_W-1:0] splice_wr_data;
  wire [CELL_W-1:0] link_rd_data;

  als_ram_1r1w #(
      .DEPTH (CELLS),
      .WIDTH (CELL_W),
      .ADDR_W(CELL_W)
  ) u_links (
      .clk    (clk),
      .rd_en  (acc1_link_rd || pop_rd_en),
      .rd_addr(acc1_link_rd ? acc1_addr[BUF_ADDR_W-1:1] : pop_rd_addr),
      .rd_data(link_rd_data),
      .wr_en  (acc1_link_wr || splice_wr_en),
      .wr_addr(acc1_link_wr ? acc1_link_prev : splice_wr_addr),
      .wr_data(acc1_link_wr ? acc1_addr[BUF_ADDR_W-1:1] : splice_wr_data)
  );

  // Read data stage
  reg acc2_valid;
  reg [PORT_W-1:0] acc2_port;
  reg acc2_half;
  reg [BANK_W-1:0] acc2_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc2_valid <= 1'b0;
      acc2_port <= {PORT_W{1'b0}};
      acc2_half <= 1'b0;
      acc2_bank <= {BANK_W{1'b0}};
      rd_valid <= 1'b0;
      rd_port <= {PORT_W{1'b0}};
      rd_resp_half <= 1'b0;
      rd_next <= {CELL_W{1'b0}};
    end else begin
      acc2_valid <= acc1_valid && acc1_read;
      acc2_port <= acc1_port;
      acc2_half <= acc1_addr[0];
      acc2_bank <= acc1_bank;
      rd_valid <= acc2_valid;
      rd_port <= acc2_port;
      rd_resp_half <= acc2_half;
      if (acc2_valid && acc2_half) begin
        rd_next <= link_rd_data;
      end
    end
  end

  always @(posedge clk) begin
    if (acc2_valid) begin
      rd_data <= bank_rdata[acc2_bank];
    end
  end

  // Allocator and frame table
  wire rel_free_valid;
  wire [CELL_W-1:0] rel_free_head;
  wire [CELL_W-1:0] rel_free_tail;
  wire [FRAME_CELLS_W-1:0] rel_free_n;
  wire [CLASS_W-1:0] rel_free_class;
  wire [SPLICE_W:0] splice_count;

  als_bm_alloc u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .acc_req        (acc_req),
      .acc_op         (acc_op),
      .acc_aclass     (acc_aclass),
      .acc_n          (acc_n),
      .acc_head       (acc_head),
      .acc_tail       (acc_tail),
      .acc_done       (acc_done),
      .acc_result     (acc_result),
      .acc_cell       (acc_cell),
      .cfg_quota      (cfg_quota),
      .cfg_rsv_tt     (cfg_rsv_tt),
      .cfg_rsv_pcf    (cfg_rsv_pcf),
      .rel_free_valid (rel_free_valid),
      .rel_free_head  (rel_free_head),
      .rel_free_tail  (rel_free_tail),
      .rel_free_n     (rel_free_n),
      .rel_free_class (rel_free_class),
      .splice_count   (splice_count),
      .link_rd_busy   (acc1_link_rd),
      .link_wr_busy   (acc1_link_wr),
      .pop_rd_en      (pop_rd_en),
      .pop_rd_addr    (pop_rd_addr),
      .link_rd_data   (link_rd_data),
      .splice_wr_en   (splice_wr_en),
      .splice_wr_addr (splice_wr_addr),
      .splice_wr_data (splice_wr_data),
      .link_block     (link_block),
      .sts_free_cells (sts_free_cells),
      .sts_class_cells(sts_class_cells)
  );

  als_bm_ftab u_ftab (
      .clk           (clk),
      .rst_n         (rst_n),
      .ref_valid     (ref_valid),
      .ref_ready     (ref_ready),
      .ref_data      (ref_data),
      .rf_rel_valid  (rf_rel_valid),
      .rf_rel_ready  (rf_rel_ready),
      .rf_rel_data   (rf_rel_data),
      .eg_rel_valid  (eg_rel_valid),
      .eg_rel_ready  (eg_rel_ready),
      .eg_rel_data   (eg_rel_data),
      .splice_count  (splice_count),
      .rel_free_valid(rel_free_valid),
      .rel_free_head (rel_free_head),
      .rel_free_tail (rel_free_tail),
      .rel_free_n    (rel_free_n),
      .rel_free_class(rel_free_class)
  );

  // Nothing to sweep: cells come from a counter and the frame table is
  // written before it is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

endmodule
