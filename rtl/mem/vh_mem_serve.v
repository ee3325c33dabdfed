// Serve engine of the memory interface. A read held on a write whose B failed is answered
// from that write's data in the write queue instead of from memory, one read at a time and
// one beat at a time, every chunk poisoned. When the read was granted UC to the egress, the
// tracker is first told to mark it dirty, and the requester then owns the line.
`include "vh_widths.vh"

module vh_mem_serve (
    input wire clk,
    input wire rst_n,

    // Reads waiting to be served, and the fields of the one picked
    input  wire [    `VH_TRK_N-1:0] serve_candidates,
    output wire [    `VH_TRK_W-1:0] serve_pick,
    input  wire                     serve_pick_own,
    input  wire [    `VH_DST_W-1:0] serve_pick_dst,
    input  wire [`VH_WQ_SLOT_W-1:0] serve_pick_slot,
    output wire                     serve_start,
    input  wire                     serve_wait,
    output wire                     serve_busy,
    output wire                     serve_block,

    input wire                 trk_mem_detach_valid,
    input wire [`VH_TRK_W-1:0] trk_mem_detach_trk,

    // Write-queue reads
    input  wire                     rtn_empty,
    output wire                     serve_read_valid,
    output reg  [`VH_WQ_SLOT_W-1:0] serve_slot,
    output reg                      serve_beat,
    input  wire                     serve_read_ready,
    input  wire                     serve_take_ok,
    input  wire                     serve_rdata_valid,
    output wire                     serve_take,

    // Beats into the return queue
    output wire                 serve_push,
    output reg  [`VH_TRK_W-1:0] serve_trk,
    output reg  [`VH_DST_W-1:0] serve_dst
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SERVE_STATE_W = 3;
  localparam [SERVE_STATE_W-1:0] SERVE_IDLE = 3'd0;
  localparam [SERVE_STATE_W-1:0] SERVE_NOTE = 3'd1;
  localparam [SERVE_STATE_W-1:0] SERVE_GAP = 3'd2;
  localparam [SERVE_STATE_W-1:0] SERVE_ISSUE = 3'd3;
  localparam [SERVE_STATE_W-1:0] SERVE_FLY = 3'd4;

  reg [SERVE_STATE_W-1:0] serve_state;
  reg serve_drop;
  reg serve_own;

  // Only the index of the pick is used, not its one-hot form
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VH_TRK_N-1:0] serve_hot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire serve_any;
  vh_ffs #(
      .N(VH_TRK_N)
  ) u_serve_pick (
      .ffs_in(serve_candidates),
      .ffs_onehot(serve_hot),
      .ffs_idx(serve_pick),
      .ffs_any(serve_any)
  );

  assign serve_start = (serve_state == SERVE_IDLE) && serve_any;
  assign serve_busy = serve_state != SERVE_IDLE;
  assign serve_block = (serve_state == SERVE_ISSUE) || (serve_state == SERVE_FLY);

  // The serve read waits for an empty return queue, and R stays blocked until its beat is in
  assign serve_read_valid = (serve_state == SERVE_ISSUE) && rtn_empty;
  wire serve_issue = serve_read_valid && serve_read_ready;
  // The reader takes the dirty line unless the write queue has already started putting it back
  // into the LLC or has given it to an earlier reader. A reader whose tracker detaches in this
  // cycle still takes it, because its CompData then goes out poisoned from the tracker.
  assign serve_take = (serve_state == SERVE_NOTE) && !serve_wait && !serve_drop && serve_own
      && serve_take_ok;
  assign serve_push = (serve_state == SERVE_FLY) && serve_rdata_valid && !serve_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_state <= SERVE_IDLE;
      serve_drop  <= 1'b0;
      serve_own   <= 1'b0;
      serve_beat  <= 1'b0;
      serve_trk   <= {VH_TRK_W{1'b0}};
      serve_dst   <= VH_DST_EGR;
      serve_slot  <= {VH_WQ_SLOT_W{1'b0}};
    end else begin
      case (serve_state)
        SERVE_IDLE:
        if (serve_any) begin
          serve_state <= SERVE_NOTE;
          serve_drop  <= trk_mem_detach_valid && (trk_mem_detach_trk == serve_pick);
          serve_own   <= serve_pick_own;
          serve_beat  <= 1'b0;
          serve_trk   <= serve_pick;
          serve_dst   <= serve_pick_dst;
          serve_slot  <= serve_pick_slot;
        end
        SERVE_NOTE: if (!serve_wait) serve_state <= SERVE_GAP;
        SERVE_GAP: serve_state <= SERVE_ISSUE;
        SERVE_ISSUE: if (serve_issue) serve_state <= SERVE_FLY;
        SERVE_FLY:
        if (serve_rdata_valid) begin
          serve_beat  <= 1'b1;
          serve_state <= serve_beat ? SERVE_IDLE : SERVE_ISSUE;
        end
        default: serve_state <= SERVE_IDLE;
      endcase
      if ((serve_state != SERVE_IDLE) && trk_mem_detach_valid && (trk_mem_detach_trk == serve_trk))
        serve_drop <= 1'b1;
    end
  end

endmodule
