// Places of the free cells for the buffer manager harnesses: the place
// counts, the copy of the link table, and the cells never used, in the
// supply queue, on the free list and in the splice queue's chains. The
// including harness defines ALS_BM_ALLOC, ALS_BM_LINKS and ALS_BM_LINK_READ
// as the paths of the allocator, the link table and its read data.

  // Place counts are wide enough that no state the induction step tries,
  // with every queue full of repeats, can wrap a count back to one
  localparam PLACE_W = 6;
  localparam PLACES_W = TABLE_CELLS * PLACE_W;

  function [TABLE_CELLS-1:0] cell_bit;
    input [CELL_ADDR_W-1:0] position;
    begin
      cell_bit = {{(TABLE_CELLS - 1) {1'b0}}, 1'b1} << position;
    end
  endfunction

  function [PLACES_W-1:0] add_places;
    input [PLACES_W-1:0] places;
    input [TABLE_CELLS-1:0] cells;
    integer cell_index;
    begin
      add_places = places;
      for (cell_index = 0; cell_index < TABLE_CELLS; cell_index = cell_index + 1) begin
        add_places[cell_index*PLACE_W+:PLACE_W] = places[cell_index*PLACE_W+:PLACE_W] +
            {{(PLACE_W - 1) {1'b0}}, cells[cell_index]};
      end
    end
  endfunction

  function [PLACES_W-1:0] sum_places;
    input [PLACES_W-1:0] first;
    input [PLACES_W-1:0] second;
    integer cell_index;
    begin
      for (cell_index = 0; cell_index < TABLE_CELLS; cell_index = cell_index + 1) begin
        sum_places[cell_index*PLACE_W+:PLACE_W] = first[cell_index*PLACE_W+:PLACE_W] +
            second[cell_index*PLACE_W+:PLACE_W];
      end
    end
  endfunction

  // Copy of the link table
  reg [CELL_ADDR_W*TABLE_CELLS-1:0] links;
  integer copy_index;
  always @(*) begin
    for (copy_index = 0; copy_index < TABLE_CELLS; copy_index = copy_index + 1) begin
      links[copy_index*CELL_ADDR_W+:CELL_ADDR_W] = `ALS_BM_LINKS.g_flops.mem[copy_index];
    end
  end

  // Never used and in the supply queue
  reg [PLACES_W-1:0] supply_places;
  reg [TABLE_CELLS-1:0] supply_mask;
  reg [SUPPLY_W-1:0] supply_slot;
  integer supply_index;
  always @(*) begin
    supply_places = {PLACES_W{1'b0}};
    supply_mask = {TABLE_CELLS{1'b0}};
    for (supply_index = 0; supply_index < TABLE_CELLS; supply_index = supply_index + 1) begin
      if (supply_index >= `ALS_BM_ALLOC.fresh_next) begin
        supply_mask[supply_index] = 1'b1;
      end
    end
    supply_places = add_places(supply_places, supply_mask);
    for (supply_index = 0; supply_index < SUPPLY_DEPTH; supply_index = supply_index + 1) begin
      supply_slot = `ALS_BM_ALLOC.supply_read + supply_index[SUPPLY_W-1:0];
      if (supply_index < `ALS_BM_ALLOC.supply_count) begin
        supply_places = add_places(supply_places, cell_bit(`ALS_BM_ALLOC.supply_cell[supply_slot]));
        supply_mask = supply_mask | cell_bit(`ALS_BM_ALLOC.supply_cell[supply_slot]);
      end
    end
  end

  // Free list, whose head moves to the link read a cycle after a pop
  reg [PLACES_W-1:0] list_places;
  reg [TABLE_CELLS-1:0] list_mask;
  reg [CELL_ADDR_W-1:0] list_walk;
  reg list_ok;
  integer list_index;
  always @(*) begin
    list_places = {PLACES_W{1'b0}};
    list_mask = {TABLE_CELLS{1'b0}};
    list_ok = 1'b1;
    list_walk = `ALS_BM_ALLOC.pop_pending && `ALS_BM_ALLOC.pop_keep ? `ALS_BM_LINK_READ :
        `ALS_BM_ALLOC.list_head;
    for (list_index = 0; list_index < TABLE_CELLS; list_index = list_index + 1) begin
      if (list_index < `ALS_BM_ALLOC.list_length) begin
        list_places = add_places(list_places, cell_bit(list_walk));
        list_mask = list_mask | cell_bit(list_walk);
        if (list_index == `ALS_BM_ALLOC.list_length - 1 && list_walk != `ALS_BM_ALLOC.list_tail) begin
          list_ok = 1'b0;
        end
        list_walk = links[list_walk*CELL_ADDR_W+:CELL_ADDR_W];
      end
    end
  end

  // Chains in the splice queue
  reg [PLACES_W-1:0] splice_places;
  reg [TABLE_CELLS-1:0] splice_mask;
  reg [CELL_COUNT_W-1:0] splice_total;
  reg [SPLICE_W-1:0] splice_slot;
  reg [FRAME_CELLS_W-1:0] splice_length;
  reg [CELL_ADDR_W-1:0] splice_walk;
  reg splice_ok;
  integer splice_index;
  integer splice_step;
  always @(*) begin
    splice_places = {PLACES_W{1'b0}};
    splice_mask = {TABLE_CELLS{1'b0}};
    splice_total = {CELL_COUNT_W{1'b0}};
    splice_ok = 1'b1;
    for (splice_index = 0; splice_index < SPLICE_DEPTH; splice_index = splice_index + 1) begin
      splice_slot = `ALS_BM_ALLOC.splice_read + splice_index[SPLICE_W-1:0];
      splice_length = `ALS_BM_ALLOC.splice_cells[splice_slot];
      splice_walk = `ALS_BM_ALLOC.splice_head[splice_slot];
      if (splice_index < `ALS_BM_ALLOC.splice_count) begin
        splice_total = splice_total + splice_length;
        if (splice_length == 0 || splice_length > FRAME_MAX) splice_ok = 1'b0;
        for (splice_step = 0; splice_step < FRAME_MAX; splice_step = splice_step + 1) begin
          if (splice_step < splice_length) begin
            splice_places = add_places(splice_places, cell_bit(splice_walk));
            splice_mask = splice_mask | cell_bit(splice_walk);
            if (splice_step == splice_length - 1 && splice_walk != `ALS_BM_ALLOC.splice_tail[splice_slot]) begin
              splice_ok = 1'b0;
            end
            splice_walk = links[splice_walk*CELL_ADDR_W+:CELL_ADDR_W];
          end
        end
      end
    end
  end
