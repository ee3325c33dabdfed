// One copy of the line buffer read address: the LLC port or the pick of the other three.
// Synthesis merges identical logic, so each copy is an instance of this module and the
// keep_hierarchy attribute holds every instance apart with a driver of its own.
(* keep_hierarchy *)
module vh_dbuf_read_addr #(
    parameter AW = 8
) (
    input  wire          pick_lld,
    input  wire [AW-1:0] lld_addr,
    input  wire [AW-1:0] other_addr,
    output wire [AW-1:0] addr
);

  assign addr = pick_lld ? lld_addr : other_addr;

endmodule
