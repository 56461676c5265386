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
    acc_class,
    acc_cells,
    acc_head,
    acc_tail,
    acc_done,
    acc_result,
    acc_cell,
    cfg_quota,
    cfg_rsv_tt,
    cfg_rsv_pcf,
    reference_valid,
    reference_ready,
    reference_data,
    filter_release_valid,
    filter_release_ready,
    filter_release_data,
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
    egress_release_valid,
    egress_release_ready,
    egress_release_data,
    status_free_cells,
    status_class_cells,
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

  // Cell index width. Only the formal harness narrows it, to prove the
  // cell accounting over a few cells; the data banks keep their size.
  parameter CELL_ADDR_W = CELL_W;
  localparam WORD_ADDR_W = CELL_ADDR_W + 1;
  localparam CELL_TOTAL = 1 << CELL_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire [ALL_PORTS-1:0] wr_req;
  input wire [ALL_PORTS*WORD_ADDR_W-1:0] wr_addr;
  input wire [ALL_PORTS*BUF_WORD_W-1:0] wr_data;
  input wire [ALL_PORTS*WR_TIER_W-1:0] wr_tier;
  input wire [ALL_PORTS-1:0] wr_link_en;
  input wire [ALL_PORTS*CELL_ADDR_W-1:0] wr_link_prev;
  output wire [ALL_PORTS-1:0] wr_gnt;
  input wire [ALL_PORTS-1:0] acc_req;
  input wire [ALL_PORTS*ACC_OP_W-1:0] acc_op;
  input wire [ALL_PORTS*ACLASS_W-1:0] acc_class;
  input wire [ALL_PORTS*FRAME_CELLS_W-1:0] acc_cells;
  input wire [ALL_PORTS*CELL_ADDR_W-1:0] acc_head;
  input wire [ALL_PORTS*CELL_ADDR_W-1:0] acc_tail;
  output wire [ALL_PORTS-1:0] acc_done;
  output wire [ACC_RESULT_W-1:0] acc_result;
  output wire [CELL_ADDR_W-1:0] acc_cell;
  input wire [4*CELL_COUNT_W-1:0] cfg_quota;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_tt;
  input wire [CELL_COUNT_W-1:0] cfg_rsv_pcf;
  input wire reference_valid;
  output wire reference_ready;
  input wire [REF_W-1:0] reference_data;
  input wire filter_release_valid;
  output wire filter_release_ready;
  input wire [REL_W-1:0] filter_release_data;
  input wire [ALL_PORTS-1:0] rd_req;
  input wire [ALL_PORTS*CELL_ADDR_W-1:0] rd_cell;
  input wire [ALL_PORTS-1:0] rd_half;
  input wire [ALL_PORTS-1:0] rd_first;
  input wire [ALL_PORTS-1:0] rd_race;
  output wire [ALL_PORTS-1:0] rd_gnt;
  output reg rd_valid;
  output reg [PORT_W-1:0] rd_port;
  output reg rd_resp_half;
  output reg [BUF_WORD_W-1:0] rd_data;
  output reg [CELL_ADDR_W-1:0] rd_next;
  input wire egress_release_valid;
  output wire egress_release_ready;
  input wire [REL_W-1:0] egress_release_data;
  output wire [CELL_COUNT_W-1:0] status_free_cells;
  output wire [4*CELL_COUNT_W-1:0] status_class_cells;
  output reg init_done;

  genvar gi;

  // Arbiter
  wire arbiter_valid;
  wire arbiter_read;
  wire [PORT_W-1:0] arbiter_port;
  wire [REQ_W-1:0] arbiter_index;
  wire link_block;

  als_bm_arbiter u_arbiter (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_req       (wr_req),
      .wr_tier      (wr_tier),
      .wr_link_en   (wr_link_en),
      .rd_req       (rd_req),
      .rd_first     (rd_first),
      .rd_race      (rd_race),
      .link_block   (link_block),
      .wr_gnt       (wr_gnt),
      .rd_gnt       (rd_gnt),
      .arbiter_valid(arbiter_valid),
      .arbiter_read (arbiter_read),
      .arbiter_port (arbiter_port),
      .arbiter_index(arbiter_index)
  );

  // Per-port request buses padded to every value of a port number, so
  // no index can pass their end
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam PAD = PORT_SLOTS - ALL_PORTS;
  wire [PORT_SLOTS-1:0] rd_half_slots = {{PAD{1'b0}}, rd_half};
  wire [PORT_SLOTS-1:0] wr_link_en_slots = {{PAD{1'b0}}, wr_link_en};
  wire [PORT_SLOTS*CELL_ADDR_W-1:0] wr_link_prev_slots = {
    {(PAD * CELL_ADDR_W) {1'b0}}, wr_link_prev
  };

  // Every requester's word address in the order of the arbiter's index
  // (writes, then reads), padded to every value of an index. The access
  // address is taken by the granted index itself, so the port number and
  // the read flag that the arbiter decodes from it stay off this path.
  localparam REQUEST_SLOTS = 1 << REQ_W;
  localparam REQUEST_PAD = REQUEST_SLOTS - REQUESTERS;
  wire [ALL_PORTS*WORD_ADDR_W-1:0] rd_word_address;
  generate
    for (gi = 0; gi < ALL_PORTS; gi = gi + 1) begin : g_rd_word_address
      assign rd_word_address[gi*WORD_ADDR_W+:WORD_ADDR_W] = {
        rd_cell[gi*CELL_ADDR_W+:CELL_ADDR_W], rd_half[gi]
      };
    end
  endgenerate
  wire [REQUEST_SLOTS*WORD_ADDR_W-1:0] request_address_slots = {
    {(REQUEST_PAD * WORD_ADDR_W) {1'b0}}, rd_word_address, wr_addr
  };
  wire [PORT_SLOTS*BUF_WORD_W-1:0] wr_data_slots = {{(PAD * BUF_WORD_W) {1'b0}}, wr_data};

  // Access stage: the granted request is registered and drives the RAMs
  reg access_valid_s1;
  reg access_read_s1;
  reg access_write_s1;
  reg access_link_read_s1;
  reg [PORT_W-1:0] access_port_s1;
  reg [WORD_ADDR_W-1:0] access_address_s1;
  wire [BUF_WORD_W-1:0] access_write_data_s1;
  reg access_link_write_s1;
  reg [CELL_ADDR_W-1:0] access_link_previous_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid_s1 <= 1'b0;
      access_read_s1 <= 1'b0;
      access_write_s1 <= 1'b0;
      access_link_read_s1 <= 1'b0;
      access_port_s1 <= {PORT_W{1'b0}};
      access_address_s1 <= {WORD_ADDR_W{1'b0}};
      access_link_write_s1 <= 1'b0;
      access_link_previous_s1 <= {CELL_ADDR_W{1'b0}};
    end else begin
      access_valid_s1 <= arbiter_valid;
      access_read_s1 <= arbiter_read;
      access_write_s1 <= !arbiter_read;
      access_link_read_s1 <= arbiter_valid && arbiter_read && rd_half_slots[arbiter_port];
      access_port_s1 <= arbiter_port;
      access_link_write_s1 <= arbiter_valid && !arbiter_read && wr_link_en_slots[arbiter_port];
      access_link_previous_s1 <= wr_link_prev_slots[arbiter_port*CELL_ADDR_W+:CELL_ADDR_W];
      access_address_s1 <= request_address_slots[arbiter_index*WORD_ADDR_W+:WORD_ADDR_W];
    end
  end

  // An ingress keeps its word unchanged for one cycle after the grant, so
  // the write data is taken from it in the access cycle and not copied.
  assign access_write_data_s1 = wr_data_slots[access_port_s1*BUF_WORD_W+:BUF_WORD_W];

  wire [BUF_ADDR_W-1:0] access_word_s1 = access_address_s1;
  wire [BANK_W-1:0] access_bank_s1 = access_word_s1[BUF_ADDR_W-1-:BANK_W];
  wire [ROW_W-1:0] access_row_s1 = access_word_s1[ROW_W-1:0];
  // The link read and the bank write enable have registers of their own,
  // because the bank enables load the read flag heavily.

  // Frame buffer banks
  wire [BUF_WORD_W-1:0] bank_read_data[0:BANKS-1];
  generate
    for (gi = 0; gi < BANKS; gi = gi + 1) begin : g_bank
      als_ram_sp #(
          .DEPTH (BANK_ROWS),
          .WIDTH (BUF_WORD_W),
          .ADDR_W(ROW_W)
      ) u_bank (
          .clk  (clk),
          .en   (access_valid_s1 && (access_bank_s1 == gi)),
          .we   (access_write_s1),
          .addr (access_row_s1),
          .wdata(access_write_data_s1),
          .rdata(bank_read_data[gi])
      );
    end
  endgenerate

  // Cell link table, shared by chaining writes, splices, free-list pops
  // and the link returned with a cell's second word
  wire pop_read_en;
  wire [CELL_ADDR_W-1:0] pop_read_address;
  wire splice_write_en;
  wire [CELL_ADDR_W-1:0] splice_write_address;
  wire [CELL_ADDR_W-1:0] splice_write_data;
  wire [CELL_ADDR_W-1:0] link_read_data;

  als_ram_1r1w #(
      .DEPTH (CELL_TOTAL),
      .WIDTH (CELL_ADDR_W),
      .ADDR_W(CELL_ADDR_W)
  ) u_links (
      .clk    (clk),
      .rd_en  (access_link_read_s1 || pop_read_en),
      .rd_addr(access_link_read_s1 ? access_address_s1[WORD_ADDR_W-1:1] : pop_read_address),
      .rd_data(link_read_data),
      .wr_en  (access_link_write_s1 || splice_write_en),
      .wr_addr(access_link_write_s1 ? access_link_previous_s1 : splice_write_address),
      .wr_data(access_link_write_s1 ? access_address_s1[WORD_ADDR_W-1:1] : splice_write_data)
  );

  // Read data stage
  reg access_valid_s2;
  reg [PORT_W-1:0] access_port_s2;
  reg access_half_s2;
  reg [BANK_W-1:0] access_bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid_s2 <= 1'b0;
      access_port_s2 <= {PORT_W{1'b0}};
      access_half_s2 <= 1'b0;
      access_bank_s2 <= {BANK_W{1'b0}};
      rd_valid <= 1'b0;
      rd_port <= {PORT_W{1'b0}};
      rd_resp_half <= 1'b0;
      rd_next <= {CELL_ADDR_W{1'b0}};
    end else begin
      access_valid_s2 <= access_valid_s1 && access_read_s1;
      access_port_s2 <= access_port_s1;
      access_half_s2 <= access_address_s1[0];
      access_bank_s2 <= access_bank_s1;
      rd_valid <= access_valid_s2;
      rd_port <= access_port_s2;
      rd_resp_half <= access_half_s2;
      if (access_valid_s2 && access_half_s2) begin
        rd_next <= link_read_data;
      end
    end
  end

  always @(posedge clk) begin
    if (access_valid_s2) begin
      rd_data <= bank_read_data[access_bank_s2];
    end
  end

  // Allocator and frame table
  wire release_free_valid;
  wire [CELL_ADDR_W-1:0] release_free_head;
  wire [CELL_ADDR_W-1:0] release_free_tail;
  wire [FRAME_CELLS_W-1:0] release_free_cells;
  wire [CLASS_W-1:0] release_free_class;
  wire [SPLICE_W:0] splice_count;

  als_bm_alloc #(
      .CELL_ADDR_W(CELL_ADDR_W)
  ) u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .acc_req             (acc_req),
      .acc_op              (acc_op),
      .acc_class           (acc_class),
      .acc_cells           (acc_cells),
      .acc_head            (acc_head),
      .acc_tail            (acc_tail),
      .acc_done            (acc_done),
      .acc_result          (acc_result),
      .acc_cell            (acc_cell),
      .cfg_quota           (cfg_quota),
      .cfg_rsv_tt          (cfg_rsv_tt),
      .cfg_rsv_pcf         (cfg_rsv_pcf),
      .release_free_valid  (release_free_valid),
      .release_free_head   (release_free_head),
      .release_free_tail   (release_free_tail),
      .release_free_cells  (release_free_cells),
      .release_free_class  (release_free_class),
      .splice_count        (splice_count),
      .link_read_busy      (access_link_read_s1),
      .link_write_busy     (access_link_write_s1),
      .pop_read_en         (pop_read_en),
      .pop_read_address    (pop_read_address),
      .link_read_data      (link_read_data),
      .splice_write_en     (splice_write_en),
      .splice_write_address(splice_write_address),
      .splice_write_data   (splice_write_data),
      .link_block          (link_block),
      .status_free_cells   (status_free_cells),
      .status_class_cells  (status_class_cells)
  );

  als_bm_ftab #(
      .CELL_ADDR_W(CELL_ADDR_W)
  ) u_ftab (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reference_valid     (reference_valid),
      .reference_ready     (reference_ready),
      .reference_data      (reference_data),
      .filter_release_valid(filter_release_valid),
      .filter_release_ready(filter_release_ready),
      .filter_release_data (filter_release_data),
      .egress_release_valid(egress_release_valid),
      .egress_release_ready(egress_release_ready),
      .egress_release_data (egress_release_data),
      .splice_count        (splice_count),
      .release_free_valid  (release_free_valid),
      .release_free_head   (release_free_head),
      .release_free_tail   (release_free_tail),
      .release_free_cells  (release_free_cells),
      .release_free_class  (release_free_class)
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
