// Schedule tables: the dispatch and release RAMs of both banks, the list
// descriptors and the table bus. After reset both RAMs are cleared in a
// 4,096-cycle sweep. Later, table reads and writes of the RAMs use the
// cycles in which no visit reads an entry.
module als_sched_table (
    clk,
    rst_n,
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_req_wdata,
    table_done,
    table_status,
    table_rdata,
    schedule_bank_active,
    schedule_switch_pending,
    bank_used,
    visit_busy,
    ram_dispatch_read,
    ram_dispatch_address,
    ram_dispatch_read_data,
    ram_release_read,
    ram_release_address,
    ram_release_read_data,
    descriptor_base,
    descriptor_count,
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
  input wire table_req_valid;
  input wire [2:0] table_req_target;
  input wire [2:0] table_req_op;
  input wire [15:0] table_req_addr;
  input wire [TBL_DATA_W-1:0] table_req_wdata;
  output reg table_done;
  output reg [1:0] table_status;
  output reg [TBL_DATA_W-1:0] table_rdata;
  input wire schedule_bank_active;
  input wire schedule_switch_pending;
  input wire [1:0] bank_used;
  input wire visit_busy;
  input wire ram_dispatch_read;
  input wire [DA:0] ram_dispatch_address;
  output wire [EW-1:0] ram_dispatch_read_data;
  input wire ram_release_read;
  input wire [RA:0] ram_release_address;
  output wire [EW-1:0] ram_release_read_data;
  output wire [ND*DW-1:0] descriptor_base;
  output wire [ND*DW-1:0] descriptor_count;
  output reg init_done;

  integer i;

  // Descriptors, index {bank, list kind} * NP + port
  reg [DW-1:0] descriptor_base_bus[0:ND-1];
  reg [DW-1:0] descriptor_count_bus[0:ND-1];

  genvar gd;
  generate
    for (gd = 0; gd < ND; gd = gd + 1) begin : g_descriptor
      assign descriptor_base[gd*DW+:DW]  = descriptor_base_bus[gd];
      assign descriptor_count[gd*DW+:DW] = descriptor_count_bus[gd];
    end
  endgenerate

  // Clearing sweep
  reg [DA:0] sweep_address;
  reg        sweeping;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_address <= {(DA + 1) {1'b0}};
      sweeping <= 1'b1;
      init_done <= 1'b0;
    end else if (sweeping) begin
      sweep_address <= sweep_address + 1'b1;
      if (&sweep_address) begin
        sweeping  <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // Request decode
  reg table_valid;
  reg [2:0] table_op;
  reg [15:0] table_address;
  reg [EW-1:0] table_write_data;
  reg table_read_wait;
  reg table_read_kind;
  wire [1:0] table_kind = table_address[SCH_ADDR_KIND_LSB+:SCH_ADDR_KIND_W];
  wire table_bank = table_address[SCH_ADDR_BANK_BIT];
  wire [11:0] table_index = table_address[SCH_ADDR_INDEX_LSB+:SCH_ADDR_INDEX_W];
  wire table_list_kind = table_index[SCH_LIST_KIND_BIT];
  wire [PORT_W-1:0] table_list_port = table_index[SCH_LIST_PORT_LSB+:PORT_W];
  wire table_is_read = table_op == TBL_OP_READ;
  wire table_is_write = table_op == TBL_OP_WRITE;
  wire table_bank_free = table_bank != schedule_bank_active && !schedule_switch_pending && !bank_used[table_bank];
  wire [DW-1:0] table_new_base = table_write_data[SCH_D_BASE_LSB+:DW];
  wire [DW-1:0] table_new_count = table_write_data[SCH_D_COUNT_LSB+:DW];

  // The checks that depend on the request alone are made as it is taken,
  // so that only the bank state is left between the request register and
  // the RAM enable.
  reg table_range;
  reg table_descriptor_fits;
  wire [1:0] req_kind = table_req_addr[SCH_ADDR_KIND_LSB+:SCH_ADDR_KIND_W];
  wire [11:0] req_index = table_req_addr[SCH_ADDR_INDEX_LSB+:SCH_ADDR_INDEX_W];
  wire [PORT_W-1:0] req_list_port = req_index[SCH_LIST_PORT_LSB+:PORT_W];
  wire req_range = !table_req_addr[SCH_ADDR_ZERO_BIT] && (
      (req_kind == SCH_KIND_DISPATCH && {1'b0, req_index} < DISPATCH_SIZE) ||
      (req_kind == SCH_KIND_RELEASE && {1'b0, req_index} < RELEASE_SIZE) ||
      (req_kind == SCH_KIND_LIST && req_index[11:5] == 7'd0 && req_list_port < NP));
  wire [DW:0] req_dsum = {1'b0, table_req_wdata[SCH_D_BASE_LSB+:DW]} +
      {1'b0, table_req_wdata[SCH_D_COUNT_LSB+:DW]};
  wire req_dfit = req_index[SCH_LIST_KIND_BIT] ? req_dsum <= RELEASE_SIZE :
      req_dsum <= DISPATCH_SIZE;
  wire                 table_ok = (table_is_read || table_is_write) && table_range &&
      (table_is_read || (table_bank_free && (table_kind != SCH_KIND_LIST || table_descriptor_fits)));
  wire [          5:0] table_descriptor = (table_bank ? 6'd2 * NP6 : 6'd0) + (table_list_kind ? NP6 : 6'd0) +
      {2'd0, table_list_port};

  // Table access to the RAMs only in cycles without a visit read
  wire table_ram_ok = table_valid && init_done && table_ok && !table_read_wait;
  wire table_dispatch_go = table_ram_ok && table_kind == SCH_KIND_DISPATCH && !visit_busy;
  wire table_release_go = table_ram_ok && table_kind == SCH_KIND_RELEASE && !visit_busy;

  // RAM ports
  wire ram_dispatch_enable = sweeping || ram_dispatch_read || table_dispatch_go;
  wire ram_dispatch_write = sweeping || (table_dispatch_go && table_is_write);
  wire [         DA:0] ram_dispatch_row = sweeping ? sweep_address : visit_busy ? ram_dispatch_address :
      {table_bank, table_index[DA-1:0]};
  wire ram_release_enable = (sweeping && !sweep_address[DA]) || ram_release_read || table_release_go;
  wire ram_release_write = sweeping || (table_release_go && table_is_write);
  wire [         RA:0] ram_release_row = sweeping ? sweep_address[RA:0] : visit_busy ? ram_release_address :
      {table_bank, table_index[RA-1:0]};
  wire [EW-1:0] ram_wdata = sweeping ? {EW{1'b0}} : table_write_data;

  als_ram_sp #(
      .DEPTH (2 * SCHED_DISPATCH_ENTRIES),
      .WIDTH (EW),
      .ADDR_W(DA + 1)
  ) u_ram_dispatch (
      .clk  (clk),
      .en   (ram_dispatch_enable),
      .we   (ram_dispatch_write),
      .addr (ram_dispatch_row),
      .wdata(ram_wdata),
      .rdata(ram_dispatch_read_data)
  );

  als_ram_sp #(
      .DEPTH (2 * SCHED_RELEASE_ENTRIES),
      .WIDTH (EW),
      .ADDR_W(RA + 1)
  ) u_ram_release (
      .clk  (clk),
      .en   (ram_release_enable),
      .we   (ram_release_write),
      .addr (ram_release_row),
      .wdata(ram_wdata),
      .rdata(ram_release_read_data)
  );

  // Request and answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid           <= 1'b0;
      table_op              <= 3'd0;
      table_address         <= 16'd0;
      table_write_data      <= {EW{1'b0}};
      table_range           <= 1'b0;
      table_descriptor_fits <= 1'b0;
      table_read_wait       <= 1'b0;
      table_read_kind       <= 1'b0;
      table_done            <= 1'b0;
      table_status          <= TBL_OK;
      table_rdata           <= {TBL_DATA_W{1'b0}};
      for (i = 0; i < ND; i = i + 1) begin
        descriptor_base_bus[i]  <= {DW{1'b0}};
        descriptor_count_bus[i] <= {DW{1'b0}};
      end
    end else begin
      table_done <= 1'b0;
      if (table_req_valid && table_req_target == TBL_SCHED && !table_valid) begin
        table_valid <= 1'b1;
        table_op    <= table_req_op;
        table_address  <= table_req_addr;
        table_write_data <= table_req_wdata[EW-1:0];
        table_range <= req_range;
        table_descriptor_fits  <= req_dfit;
      end
      if (table_valid && init_done) begin
        if (table_read_wait) begin
          table_read_wait <= 1'b0;
          table_valid <= 1'b0;
          table_done <= 1'b1;
          table_status <= TBL_OK;
          table_rdata <= {
            {(TBL_DATA_W - EW) {1'b0}},
            table_read_kind ? ram_release_read_data : ram_dispatch_read_data
          };
        end else if (!table_ok) begin
          table_valid  <= 1'b0;
          table_done   <= 1'b1;
          table_status <= TBL_ERROR;
          table_rdata  <= {TBL_DATA_W{1'b0}};
        end else if (table_kind == SCH_KIND_LIST) begin
          table_valid  <= 1'b0;
          table_done   <= 1'b1;
          table_status <= TBL_OK;
          table_rdata  <= {TBL_DATA_W{1'b0}};
          if (table_is_write) begin
            descriptor_base_bus[table_descriptor]  <= table_new_base;
            descriptor_count_bus[table_descriptor] <= table_new_count;
          end else begin
            // table_ok holds the port below 11, so table_descriptor stays below ND
            table_rdata[SCH_D_BASE_LSB+:DW]  <= (table_descriptor < ND) ? descriptor_base_bus[table_descriptor] : {DW{1'b0}};
            table_rdata[SCH_D_COUNT_LSB+:DW] <= (table_descriptor < ND) ? descriptor_count_bus[table_descriptor] : {DW{1'b0}};
          end
        end else if (table_dispatch_go || table_release_go) begin
          if (table_is_write) begin
            table_valid  <= 1'b0;
            table_done   <= 1'b1;
            table_status <= TBL_OK;
            table_rdata  <= {TBL_DATA_W{1'b0}};
          end else begin
            table_read_wait <= 1'b1;
            table_read_kind <= table_release_go;
          end
        end
      end
    end
  end

endmodule
