// Two-choice hash table with its overflow CAM. A slot reads both buckets
// in its second cycle, compares all sixteen keys in the third and, for a
// command, writes the changed bucket row or CAM entry in the fourth.
module als_cls_hash (
    clk,
    rst_n,
    sweep_en,
    sweep_address,
    hash_go_s1,
    hash_command_s1,
    hash_key_s1,
    command_operation,
    command_address,
    command_write_data,
    hash_hit_s3,
    hash_result_s3,
    hash_status,
    hash_read_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_cls_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire sweep_en;
  input wire [HASH_BUCKET_W-1:0] sweep_address;
  input wire hash_go_s1;
  input wire hash_command_s1;
  input wire [HE_KEY_W-1:0] hash_key_s1;
  input wire [TBL_OP_W-1:0] command_operation;
  input wire [TBL_ADDR_W-1:0] command_address;
  input wire [HE_W-1:0] command_write_data;
  output reg hash_hit_s3;
  output reg [HE_RESULT_W-1:0] hash_result_s3;
  output reg [TBL_STATUS_W-1:0] hash_status;
  output reg [TBL_DATA_W-1:0] hash_read_data;

  localparam PLACES = 2 * HASH_WAYS + HASH_CAM_ENTRIES;
  localparam PLACE_W = 4;

  // Bucket RAM ports
  reg bank0_en;
  reg bank0_we;
  reg [HASH_BUCKET_W-1:0] bank0_address;
  reg [HASH_ROW_W-1:0] bank0_write_data;
  wire [HASH_ROW_W-1:0] bank0_read_data;
  reg bank1_en;
  reg bank1_we;
  reg [HASH_BUCKET_W-1:0] bank1_address;
  reg [HASH_ROW_W-1:0] bank1_write_data;
  wire [HASH_ROW_W-1:0] bank1_read_data;

  // CAM entries
  reg [HASH_CAM_ENTRIES*HE_W-1:0] cam_entries;
  reg [HASH_CAM_ENTRIES-1:0] cam_match_s2;

  // Stage registers
  reg hash_go_s2;
  reg hash_command_s2;
  reg [HE_KEY_W-1:0] hash_key_s2;
  reg [HASH_BUCKET_W-1:0] hash_bucket0_s2;
  reg [HASH_BUCKET_W-1:0] hash_bucket1_s2;

  reg write_bank0_s3;
  reg write_bank1_s3;
  reg write_cam_s3;
  reg [HASH_WAY_W-1:0] write_way_s3;
  reg [HASH_CAM_W-1:0] write_cam_index_s3;
  reg [HE_W-1:0] write_entry_s3;
  reg [HASH_BUCKET_W-1:0] write_bucket_s3;

  wire [HASH_BUCKET_W-1:0] hash_h0_s1;
  wire [HASH_BUCKET_W-1:0] hash_h1_s1;
  wire hash_by_index_s1;

  // Third cycle: compare and decide
  wire [2*HASH_WAYS*HE_W-1:0] rows_s2;
  wire [PLACES-1:0] match_s2;
  reg [PLACE_W-1:0] place_s2;
  reg found_s2;
  reg [HE_W-1:0] found_entry_s2;
  reg [HE_LOC_W-1:0] found_loc_s2;
  reg [2:0] used0_s2;
  reg [2:0] used1_s2;
  reg [HASH_WAY_W-1:0] free_way0_s2;
  reg [HASH_WAY_W-1:0] free_way1_s2;
  reg [HASH_CAM_W-1:0] free_cam_s2;
  reg free_cam_any_s2;
  wire [HE_W-1:0] command_entry;
  wire index_ok;
  wire index_cam;
  reg [HE_W-1:0] index_entry_s2;

  integer i;

  function [7:0] rotl8;
    input [7:0] value;
    input integer amount;
    begin
      rotl8 = (value << amount) | (value >> (8 - amount));
    end
  endfunction

  function [HASH_BUCKET_W-1:0] hash0;
    input [HE_KEY_W-1:0] key;
    reg [63:0] padded;
    integer b;
    begin
      padded = {{(64 - HE_KEY_W) {1'b0}}, key};
      hash0  = 8'd0;
      for (b = 0; b < 8; b = b + 1) hash0 = hash0 ^ padded[8*b+:8];
    end
  endfunction

  function [HASH_BUCKET_W-1:0] hash1;
    input [HE_KEY_W-1:0] key;
    reg [63:0] padded;
    integer b;
    begin
      padded = {{(64 - HE_KEY_W) {1'b0}}, key};
      hash1  = 8'd0;
      for (b = 0; b < 8; b = b + 1) hash1 = hash1 ^ rotl8(padded[8*b+:8], b);
    end
  endfunction

  // Second cycle: bucket read
  assign hash_h0_s1 = hash0(hash_key_s1);
  assign hash_h1_s1 = hash1(hash_key_s1);
  assign hash_by_index_s1 = hash_command_s1 && (command_operation == TBL_OP_READ || command_operation == TBL_OP_WRITE);

  always @(*) begin
    bank0_en = 1'b0;
    bank0_we = 1'b0;
    bank0_address = hash_h0_s1;
    bank0_write_data = bank0_read_data;
    bank1_en = 1'b0;
    bank1_we = 1'b0;
    bank1_address = hash_h1_s1;
    bank1_write_data = bank1_read_data;
    if (sweep_en) begin
      bank0_en = 1'b1;
      bank0_we = 1'b1;
      bank0_address = sweep_address;
      bank0_write_data = {HASH_ROW_W{1'b0}};
      bank1_en = 1'b1;
      bank1_we = 1'b1;
      bank1_address = sweep_address;
      bank1_write_data = {HASH_ROW_W{1'b0}};
    end else if (hash_go_s1) begin
      bank0_en = 1'b1;
      bank1_en = 1'b1;
      if (hash_by_index_s1) begin
        bank0_address = command_address[HASH_WAY_W+:HASH_BUCKET_W];
        bank1_address = command_address[HASH_WAY_W+:HASH_BUCKET_W];
      end
    end else if (write_bank0_s3 || write_bank1_s3) begin
      // Rows still hold the slot's own read, because no slot reads in between
      bank0_en = write_bank0_s3;
      bank0_we = write_bank0_s3;
      bank0_address = write_bucket_s3;
      bank0_write_data[write_way_s3*HE_W+:HE_W] = write_entry_s3;
      bank1_en = write_bank1_s3;
      bank1_we = write_bank1_s3;
      bank1_address = write_bucket_s3;
      bank1_write_data[write_way_s3*HE_W+:HE_W] = write_entry_s3;
    end
  end

  als_ram_sp #(
      .DEPTH (HASH_BUCKETS),
      .WIDTH (HASH_ROW_W),
      .ADDR_W(HASH_BUCKET_W)
  ) u_bank0 (
      .clk  (clk),
      .en   (bank0_en),
      .we   (bank0_we),
      .addr (bank0_address),
      .wdata(bank0_write_data),
      .rdata(bank0_read_data)
  );

  als_ram_sp #(
      .DEPTH (HASH_BUCKETS),
      .WIDTH (HASH_ROW_W),
      .ADDR_W(HASH_BUCKET_W)
  ) u_bank1 (
      .clk  (clk),
      .en   (bank1_en),
      .we   (bank1_we),
      .addr (bank1_address),
      .wdata(bank1_write_data),
      .rdata(bank1_read_data)
  );

  // CAM compare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_match_s2 <= {HASH_CAM_ENTRIES{1'b0}};
      hash_go_s2 <= 1'b0;
      hash_command_s2 <= 1'b0;
      hash_key_s2 <= {HE_KEY_W{1'b0}};
      hash_bucket0_s2 <= {HASH_BUCKET_W{1'b0}};
      hash_bucket1_s2 <= {HASH_BUCKET_W{1'b0}};
    end else begin
      for (i = 0; i < HASH_CAM_ENTRIES; i = i + 1) begin
        cam_match_s2[i] <= cam_entries[i*HE_W+HE_VALID_BIT] &&
            (cam_entries[i*HE_W+HE_KEY_LSB+:HE_KEY_W] == hash_key_s1);
      end
      hash_go_s2 <= hash_go_s1 && !sweep_en;
      hash_command_s2 <= hash_command_s1 && hash_go_s1 && !sweep_en;
      hash_key_s2 <= hash_key_s1;
      hash_bucket0_s2 <= bank0_address;
      hash_bucket1_s2 <= bank1_address;
    end
  end

  // Key compare over both rows and the CAM
  assign rows_s2 = {bank1_read_data, bank0_read_data};

  genvar g;
  generate
    for (g = 0; g < 2 * HASH_WAYS; g = g + 1) begin : g_way
      assign match_s2[g] = rows_s2[g*HE_W+HE_VALID_BIT] &&
          (rows_s2[g*HE_W+HE_KEY_LSB+:HE_KEY_W] == hash_key_s2);
    end
  endgenerate
  assign match_s2[PLACES-1:2*HASH_WAYS] = cam_match_s2;

  always @(*) begin
    found_s2 = 1'b0;
    place_s2 = {PLACE_W{1'b0}};
    for (i = PLACES - 1; i >= 0; i = i - 1) begin
      if (match_s2[i]) begin
        found_s2 = 1'b1;
        place_s2 = i[PLACE_W-1:0];
      end
    end

    if (place_s2 < 2 * HASH_WAYS) begin
      found_entry_s2 = rows_s2[place_s2[HASH_WAY_W:0]*HE_W+:HE_W];
    end else begin
      found_entry_s2 = cam_entries[place_s2[HASH_CAM_W-1:0]*HE_W+:HE_W];
    end
    if (place_s2 < HASH_WAYS) begin
      found_loc_s2 = {1'b0, 1'b0, hash_bucket0_s2, place_s2[HASH_WAY_W-1:0]};
    end else if (place_s2 < 2 * HASH_WAYS) begin
      found_loc_s2 = {1'b0, 1'b1, hash_bucket1_s2, place_s2[HASH_WAY_W-1:0]};
    end else begin
      found_loc_s2 = HASH_CAM_BASE + {{(HE_LOC_W - HASH_CAM_W) {1'b0}}, place_s2[HASH_CAM_W-1:0]};
    end

    used0_s2 = 3'd0;
    used1_s2 = 3'd0;
    free_way0_s2 = {HASH_WAY_W{1'b0}};
    free_way1_s2 = {HASH_WAY_W{1'b0}};
    for (i = HASH_WAYS - 1; i >= 0; i = i - 1) begin
      if (bank0_read_data[i*HE_W+HE_VALID_BIT]) used0_s2 = used0_s2 + 1'b1;
      else free_way0_s2 = i[HASH_WAY_W-1:0];
      if (bank1_read_data[i*HE_W+HE_VALID_BIT]) used1_s2 = used1_s2 + 1'b1;
      else free_way1_s2 = i[HASH_WAY_W-1:0];
    end
    free_cam_any_s2 = 1'b0;
    free_cam_s2 = {HASH_CAM_W{1'b0}};
    for (i = HASH_CAM_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!cam_entries[i*HE_W+HE_VALID_BIT]) begin
        free_cam_any_s2 = 1'b1;
        free_cam_s2 = i[HASH_CAM_W-1:0];
      end
    end

    if (!command_address[HASH_BANK_BIT]) begin
      index_entry_s2 = bank0_read_data[command_address[HASH_WAY_W-1:0]*HE_W+:HE_W];
    end else begin
      index_entry_s2 = bank1_read_data[command_address[HASH_WAY_W-1:0]*HE_W+:HE_W];
    end
    if (index_cam) begin
      index_entry_s2 = cam_entries[command_address[HASH_CAM_W-1:0]*HE_W+:HE_W];
    end
  end

  assign command_entry = {
    command_write_data[HE_W-1:HE_VALID_BIT+1], 1'b1, command_write_data[HE_KEY_W-1:0]
  };
  assign index_ok = command_address < HASH_INDEXES;
  assign index_cam = command_address >= HASH_CAM_BASE;

  // Lookup result and command decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_hit_s3 <= 1'b0;
      hash_result_s3 <= {HE_RESULT_W{1'b0}};
      hash_status <= TBL_OK;
      hash_read_data <= {TBL_DATA_W{1'b0}};
      write_bank0_s3 <= 1'b0;
      write_bank1_s3 <= 1'b0;
      write_cam_s3 <= 1'b0;
      write_way_s3 <= {HASH_WAY_W{1'b0}};
      write_cam_index_s3 <= {HASH_CAM_W{1'b0}};
      write_entry_s3 <= {HE_W{1'b0}};
      write_bucket_s3 <= {HASH_BUCKET_W{1'b0}};
    end else begin
      write_bank0_s3 <= 1'b0;
      write_bank1_s3 <= 1'b0;
      write_cam_s3   <= 1'b0;
      if (hash_go_s2) begin
        hash_hit_s3 <= found_s2;
        hash_result_s3 <= found_s2 ? found_entry_s2[HE_W-1:HE_RESULT_LSB] : {HE_RESULT_W{1'b0}};
      end

      if (hash_command_s2) begin
        hash_status <= TBL_OK;
        hash_read_data <= {TBL_DATA_W{1'b0}};
        case (command_operation)
          TBL_OP_READ: begin
            if (index_ok) begin
              hash_read_data[HE_W-1:0] <= index_entry_s2;
              hash_read_data[HE_LOC_LSB+:HE_LOC_W] <= command_address[HE_LOC_W-1:0];
            end else begin
              hash_status <= TBL_ERROR;
            end
          end
          TBL_OP_WRITE: begin
            if (index_ok) begin
              hash_read_data[HE_LOC_LSB+:HE_LOC_W] <= command_address[HE_LOC_W-1:0];
              write_bank0_s3 <= !index_cam && !command_address[HASH_BANK_BIT];
              write_bank1_s3 <= !index_cam && command_address[HASH_BANK_BIT];
              write_cam_s3 <= index_cam;
              write_way_s3 <= command_address[HASH_WAY_W-1:0];
              write_cam_index_s3 <= command_address[HASH_CAM_W-1:0];
              write_entry_s3 <= command_write_data;
              write_bucket_s3 <= command_address[HASH_WAY_W+:HASH_BUCKET_W];
            end else begin
              hash_status <= TBL_ERROR;
            end
          end
          TBL_OP_INSERT: begin
            write_entry_s3 <= command_entry;
            if (found_s2) begin
              hash_read_data[HE_LOC_LSB+:HE_LOC_W] <= found_loc_s2;
              write_bank0_s3 <= place_s2 < HASH_WAYS;
              write_bank1_s3 <= place_s2 >= HASH_WAYS && place_s2 < 2 * HASH_WAYS;
              write_cam_s3 <= place_s2 >= 2 * HASH_WAYS;
              write_way_s3 <= place_s2[HASH_WAY_W-1:0];
              write_cam_index_s3 <= place_s2[HASH_CAM_W-1:0];
              write_bucket_s3 <= place_s2 < HASH_WAYS ? hash_bucket0_s2 : hash_bucket1_s2;
            end else if (used0_s2 != HASH_WAYS && used0_s2 <= used1_s2) begin
              hash_read_data[HE_LOC_LSB+:HE_LOC_W] <= {2'b00, hash_bucket0_s2, free_way0_s2};
              write_bank0_s3 <= 1'b1;
              write_way_s3 <= free_way0_s2;
              write_bucket_s3 <= hash_bucket0_s2;
            end else if (used1_s2 != HASH_WAYS) begin
              hash_read_data[HE_LOC_LSB+:HE_LOC_W] <= {2'b01, hash_bucket1_s2, free_way1_s2};
              write_bank1_s3 <= 1'b1;
              write_way_s3 <= free_way1_s2;
              write_bucket_s3 <= hash_bucket1_s2;
            end else if (free_cam_any_s2) begin
              hash_read_data[HE_LOC_LSB+:HE_LOC_W] <= HASH_CAM_BASE + {{(HE_LOC_W - HASH_CAM_W) {1'b0}}, free_cam_s2};
              write_cam_s3 <= 1'b1;
              write_cam_index_s3 <= free_cam_s2;
            end else begin
              hash_status <= TBL_FULL;
            end
          end
          TBL_OP_DELETE, TBL_OP_SEARCH: begin
            if (found_s2) begin
              hash_read_data[HE_W-1:0] <= found_entry_s2;
              hash_read_data[HE_LOC_LSB+:HE_LOC_W] <= found_loc_s2;
            end else begin
              hash_status <= TBL_NOT_FOUND;
            end
            if (command_operation == TBL_OP_DELETE && found_s2) begin
              write_bank0_s3 <= place_s2 < HASH_WAYS;
              write_bank1_s3 <= place_s2 >= HASH_WAYS && place_s2 < 2 * HASH_WAYS;
              write_cam_s3 <= place_s2 >= 2 * HASH_WAYS;
              write_way_s3 <= place_s2[HASH_WAY_W-1:0];
              write_cam_index_s3 <= place_s2[HASH_CAM_W-1:0];
              write_bucket_s3 <= place_s2 < HASH_WAYS ? hash_bucket0_s2 : hash_bucket1_s2;
              write_entry_s3 <= {
                found_entry_s2[HE_W-1:HE_VALID_BIT+1], 1'b0, found_entry_s2[HE_KEY_W-1:0]
              };
            end
          end
          default: hash_status <= TBL_ERROR;
        endcase
      end
    end
  end

  // CAM write in the fourth cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_entries <= {HASH_CAM_ENTRIES * HE_W{1'b0}};
    end else if (write_cam_s3) begin
      cam_entries[write_cam_index_s3*HE_W+:HE_W] <= write_entry_s3;
    end
  end

endmodule
