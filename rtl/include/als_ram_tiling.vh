// Macro tiling choice shared by the RAM wrappers. The including module
// defines KINDS and the functions kind_depth, kind_width and kind_area.

function integer kind_cost;
  input integer kind;
  input integer depth;
  input integer width;
  begin
    kind_cost = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((width + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
  end
endfunction

// Cheapest tiling, the first kind on a tie
function integer best_kind;
  input integer depth;
  input integer width;
  integer kind;
  begin
    best_kind = 0;
    for (kind = 1; kind < KINDS; kind = kind + 1) begin
      if (kind_cost(kind, depth, width) < kind_cost(best_kind, depth, width)) begin
        best_kind = kind;
      end
    end
  end
endfunction
