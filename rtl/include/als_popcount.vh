// Number of ports set in a port mask

function [3:0] popcount11;
  input [PORT_MASK_W-1:0] mask;
  integer b;
  begin
    popcount11 = 4'd0;
    for (b = 0; b < PORT_MASK_W; b = b + 1) begin
      popcount11 = popcount11 + {3'd0, mask[b]};
    end
  end
endfunction
