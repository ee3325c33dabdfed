// Tracker CAM checks: one chain tail per line, and links only onto a waiting chain
`default_nettype none
module vh_trk_cam_chk (
    input wire clk,
    input wire rst_n,

    input wire        alloc_valid,
    input wire [63:0] match_vec,
    input wire [63:0] tail_vec,
    input wire        link,
    input wire [63:0] cam_wait,
    input wire [63:0] cam_live
);

  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_valid && (match_vec != 64'd0)) |-> $onehot(
      tail_vec
  ));

  a_link_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_valid && link) |-> (match_vec != 64'd0));

  // Only a live owner can wait for its line
  a_wait_live :
  assert property (@(posedge clk) disable iff (!rst_n) (cam_wait & ~cam_live) == 64'd0);

endmodule

bind vh_trk_cam vh_trk_cam_chk u_vh_trk_cam_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .match_vec(match_vec),
    .tail_vec(tail_vec),
    .link(link),
    .cam_wait(cam_wait),
    .cam_live(cam_live)
);

`default_nettype wire
