// Included inside module bodies after vh_params.vh, so it carries no include guard

// Slice hash: XOR of 5-bit groups of PA[47:11], aligned with PA[10:6]
function [VH_SLICE_W-1:0] vh_fold_sla;
  input [VH_SLA_W-1:0] sla;
  integer k;
  reg [VH_SLICE_W*8-1:0] padded;
  begin
    padded = {{(VH_SLICE_W * 8 - VH_SLA_W) {1'b0}}, sla};
    vh_fold_sla = {VH_SLICE_W{1'b0}};
    for (k = 0; k < 8; k = k + 1) vh_fold_sla = vh_fold_sla ^ padded[k*VH_SLICE_W+:VH_SLICE_W];
  end
endfunction

// Full line address PA[47:6] from the slice-local address
function [VH_LINE_W-1:0] vh_line_of_sla;
  input [VH_SLA_W-1:0] sla;
  input [VH_SLICE_W-1:0] slice_idx;
  begin
    vh_line_of_sla = {sla, slice_idx ^ vh_fold_sla(sla)};
  end
endfunction
