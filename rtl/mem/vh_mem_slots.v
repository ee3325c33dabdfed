// Read slots of the memory interface. A read takes the lowest free slot when it goes out on AR,
// and the slot number is its ARID. The slot keeps the tracker, destination and address row of
// the read until RLAST, and notes a detach of its tracker, after which its beats are dropped.
`include "vh_widths.vh"

module vh_mem_slots (
    input wire clk,
    input wire rst_n,
    input wire dir_init_done,

    // AR issue
    input  wire                     ar_issue,
    input  wire [    `VH_TRK_W-1:0] ar_pick,
    input  wire [    `VH_DST_W-1:0] ar_dst,
    input  wire [`VH_MEM_ROW_W-1:0] ar_row,
    output wire [ `VH_AXI_ID_W-1:0] read_slot_free_idx,
    output wire                     read_slot_free_any,

    input wire                 trk_mem_detach_valid,
    input wire [`VH_TRK_W-1:0] trk_mem_detach_trk,

    // R channel
    input  wire [  `VH_AXI_ID_W-1:0] axi_rid,
    input  wire                      axi_rresp_err,
    input  wire                      axi_rlast,
    input  wire [`VH_AXI_USER_W-1:0] axi_ruser,
    input  wire                      axi_rvalid,
    output wire                      axi_rready,
    input  wire                      serve_block,
    input  wire                      rtn_head_drop,
    input  wire                      rtn_in_ready,

    // The beat taken and the slot it names
    output wire                     r_take,
    output wire                     r_known,
    output wire                     r_drop,
    output wire [    `VH_PSN_W-1:0] r_poison,
    output wire [    `VH_TRK_W-1:0] r_trk,
    output wire [    `VH_DST_W-1:0] r_dst,
    output wire                     r_beat,
    output wire [`VH_MEM_ROW_W-1:0] r_row
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam READ_SLOT_N = VH_AXI_RD_N;
  localparam READ_SLOT_W = VH_AXI_ID_W;

  reg [READ_SLOT_N-1:0] read_slot_busy;
  reg [READ_SLOT_N-1:0] read_slot_detached;
  reg [READ_SLOT_N-1:0] read_slot_beat;
  reg [VH_TRK_W-1:0] read_slot_trk[0:READ_SLOT_N-1];
  reg [VH_DST_W-1:0] read_slot_dst[0:READ_SLOT_N-1];
  reg [VH_MEM_ROW_W-1:0] read_slot_row[0:READ_SLOT_N-1];

  // Only the search index is used, not its one-hot form
  /* verilator lint_off UNUSEDSIGNAL */
  wire [READ_SLOT_N-1:0] read_slot_free_hot;
  /* verilator lint_on UNUSEDSIGNAL */
  vh_ffs #(
      .N (READ_SLOT_N),
      .IW(READ_SLOT_W)
  ) u_read_slot_free (
      .ffs_in(~read_slot_busy),
      .ffs_onehot(read_slot_free_hot),
      .ffs_idx(read_slot_free_idx),
      .ffs_any(read_slot_free_any)
  );

  // R channel
  assign r_known = (axi_rid < READ_SLOT_N[READ_SLOT_W-1:0]) && read_slot_busy[axi_rid];
  assign r_drop  = !r_known || read_slot_detached[axi_rid];
  // RREADY is raised only after initialization and while a read is out
  reg r_open;
  // R also waits in a cycle in which the return queue drops a beat, whose event goes first
  assign axi_rready = r_open && (|read_slot_busy) && !serve_block && !rtn_head_drop
      && (r_drop || rtn_in_ready);
  assign r_take = axi_rvalid && axi_rready;
  assign r_poison = axi_ruser | {VH_PSN_W{axi_rresp_err}};

  always @(posedge clk or negedge rst_n) begin : slot_regs
    integer t;
    if (!rst_n) begin
      for (t = 0; t < READ_SLOT_N; t = t + 1) begin
        read_slot_busy[t] <= 1'b0;
        read_slot_detached[t] <= 1'b0;
        read_slot_beat[t] <= 1'b0;
      end
      r_open <= 1'b0;
    end else begin
      r_open <= dir_init_done;
      for (t = 0; t < READ_SLOT_N; t = t + 1) begin
        if (read_slot_busy[t] && trk_mem_detach_valid && (read_slot_trk[t] == trk_mem_detach_trk))
          read_slot_detached[t] <= 1'b1;
        if (r_take && r_known && (axi_rid == t[READ_SLOT_W-1:0])) begin
          read_slot_beat[t] <= 1'b1;
          if (axi_rlast) read_slot_busy[t] <= 1'b0;
        end
        if (ar_issue && (read_slot_free_idx == t[READ_SLOT_W-1:0])) begin
          read_slot_busy[t] <= 1'b1;
          read_slot_beat[t] <= 1'b0;
          read_slot_detached[t] <= trk_mem_detach_valid && (trk_mem_detach_trk == ar_pick);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ar_issue) begin
      read_slot_trk[read_slot_free_idx] <= ar_pick;
      read_slot_dst[read_slot_free_idx] <= ar_dst;
      read_slot_row[read_slot_free_idx] <= ar_row;
    end
  end


  assign r_trk  = r_known ? read_slot_trk[axi_rid] : {VH_TRK_W{1'b0}};
  assign r_dst  = read_slot_dst[axi_rid];
  assign r_beat = read_slot_beat[axi_rid];
  assign r_row  = read_slot_row[axi_rid];

endmodule
