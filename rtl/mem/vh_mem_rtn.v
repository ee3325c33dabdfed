// Return queue of the memory interface: two entries from serve beats and R beats, in order
// to the egress or a line buffer. A streamed read is reported complete as its last beat
// enters, a buffer read once both beats have left. A detach drops its tracker's entries at
// the head with the beat's own fields in the report: every beat of a buffer read, but of a
// streamed read only the beats that entered too late for the tracker to hear them.
`include "vh_widths.vh"

module vh_mem_rtn (
    input wire clk,
    input wire rst_n,
    input wire rtn_in_valid,
    input wire [`VH_DST_W-1:0] rtn_in_dst,
    input wire [`VH_TRK_W-1:0] rtn_in_trk,
    input wire rtn_in_beat,
    input wire [`VH_PSN_W-1:0] rtn_in_poison,
    input wire [`VH_BEAT_W-1:0] rtn_in_data,
    input wire rtn_in_served,
    input wire [`VH_AXI_ID_W-1:0] rtn_in_rid,
    input wire [`VH_AXI_RESP_W-1:0] rtn_in_rresp,
    input wire [`VH_LINE_W-1:0] rtn_in_line,
    input wire rtn_in_line_late,
    input wire [`VH_LINE_W-1:0] rtn_line_late,
    output wire rtn_in_ready,
    output wire rtn_empty,
    output wire rtn_head_drop,
    input wire trk_mem_detach_valid,
    input wire [`VH_TRK_W-1:0] trk_mem_detach_trk,
    input wire cmp_mem_rtn_ready,
    input wire dbuf_mem_rtn_ready,
    output wire mem_rtn_valid,
    output wire [`VH_DST_W-1:0] mem_rtn_dst,
    output wire [`VH_TRK_W-1:0] mem_rtn_trk,
    output wire mem_rtn_beat,
    output wire mem_rtn_last,
    output wire [`VH_BEAT_W-1:0] mem_rtn_data,
    output wire [`VH_PSN_W-1:0] mem_rtn_poison,
    output wire mem_rtn_served,
    output wire [`VH_AXI_ID_W-1:0] mem_rtn_rid,
    output wire [`VH_AXI_RESP_W-1:0] mem_rtn_rresp,
    output wire [`VH_LINE_W-1:0] mem_rtn_line,
    output reg mem_trk_rd_done_valid,
    output reg [`VH_TRK_W-1:0] mem_trk_rd_done_trk,
    output reg mem_trk_rd_done_poison,
    output reg mem_trk_rd_taken_valid,
    output reg [`VH_TRK_W-1:0] mem_trk_rd_taken_trk,
    output wire [1:0] mem_cmp_rtn_valid,
    output wire [2*`VH_TRK_W-1:0] mem_cmp_rtn_trk
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Entry {dst, trk, beat, served, rid, rresp, poison, data}
  localparam TAG_W = 1 + VH_AXI_ID_W + VH_AXI_RESP_W;
  localparam RTN_W = VH_DST_W + VH_TRK_W + 1 + TAG_W + VH_PSN_W + VH_BEAT_W;
  localparam BEAT_BIT = VH_BEAT_W + VH_PSN_W + TAG_W;

  wire rtn_out_valid;
  wire rtn_out_ready;
  wire [RTN_W-1:0] rtn_out;

  // Queue entries
  reg [1:0] rtn_full;
  reg [1:0] rtn_drop;
  reg [RTN_W-1:0] rtn_data[0:1];
  wire [RTN_W-1:0] rtn_in = {
    rtn_in_dst,
    rtn_in_trk,
    rtn_in_beat,
    rtn_in_served,
    rtn_in_rid,
    rtn_in_rresp,
    rtn_in_poison,
    rtn_in_data
  };
  reg [1:0] rtn_fresh;
  wire [VH_TRK_W-1:0] rtn_second_trk = rtn_data[1][BEAT_BIT+1+:VH_TRK_W];
  wire [VH_DST_W-1:0] rtn_second_dst = rtn_data[1][RTN_W-1-:VH_DST_W];
  wire detach_in = trk_mem_detach_valid && (trk_mem_detach_trk == rtn_in_trk);
  wire detach_head = trk_mem_detach_valid && (trk_mem_detach_trk == mem_rtn_trk) &&
      ((mem_rtn_dst != VH_DST_EGR) || rtn_fresh[0]);
  wire detach_second = trk_mem_detach_valid && (trk_mem_detach_trk == rtn_second_trk) &&
      ((rtn_second_dst != VH_DST_EGR) || rtn_fresh[1]);

  assign rtn_in_ready = !rtn_full[1];
  assign rtn_empty = !rtn_full[0] && !rtn_full[1];
  assign rtn_out = rtn_data[0];

  // The detach comes a cycle after the timeout, so a streamed beat taken from R in the
  // timeout's cycle reaches the head just then. We hold it back that cycle and drop it next,
  // because it is late and must not also reach the requester. Such a beat was not at the head
  // before, so no waiting beat is withdrawn.
  wire detach_stream = detach_head && (mem_rtn_dst == VH_DST_EGR);
  assign rtn_out_valid = rtn_full[0] && !rtn_drop[0] && !detach_stream;
  assign rtn_head_drop = rtn_full[0] && rtn_drop[0];
  wire rtn_leave = rtn_full[0] && (rtn_drop[0] || (rtn_out_ready && !detach_stream));
  wire rtn_push = rtn_in_valid && rtn_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtn_full <= 2'b00;
      rtn_drop <= 2'b00;
    end else begin
      if (rtn_leave) begin
        rtn_full[0] <= rtn_full[1] || rtn_push;
        rtn_drop[0] <= rtn_full[1] ? (rtn_drop[1] || detach_second) : detach_in;
        rtn_full[1] <= rtn_full[1] && rtn_push;
        rtn_drop[1] <= detach_in;
      end else begin
        rtn_drop[0] <= rtn_drop[0] || detach_head;
        if (rtn_push && !rtn_full[0]) begin
          rtn_full[0] <= 1'b1;
          rtn_drop[0] <= detach_in;
        end else if (rtn_push) begin
          rtn_full[1] <= 1'b1;
          rtn_drop[1] <= detach_in;
        end else begin
          rtn_drop[1] <= rtn_drop[1] || detach_second;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rtn_leave) begin
      rtn_data[0] <= rtn_full[1] ? rtn_data[1] : rtn_in;
      rtn_data[1] <= rtn_in;
    end else if (rtn_push && !rtn_full[0]) begin
      rtn_data[0] <= rtn_in;
    end else if (rtn_push) begin
      rtn_data[1] <= rtn_in;
    end
  end

  // Entries pushed in the last cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rtn_fresh <= 2'b00;
    else if (rtn_leave) rtn_fresh <= {rtn_full[1] && rtn_push, !rtn_full[1] && rtn_push};
    else if (!rtn_full[0]) rtn_fresh <= {1'b0, rtn_push};
    else rtn_fresh <= {rtn_push, 1'b0};
  end

  // Streamed beats still to leave, for the close of a timed-out read
  assign mem_cmp_rtn_valid = {
    rtn_full[1] && !rtn_drop[1] && (rtn_second_dst == VH_DST_EGR),
    rtn_full[0] && !rtn_drop[0] && (mem_rtn_dst == VH_DST_EGR)
  };
  assign mem_cmp_rtn_trk = {rtn_second_trk, mem_rtn_trk};

  // Entry lines. An R beat's line comes from the event rows a cycle after the push, so an
  // entry pushed in the last cycle takes it from there.
  reg [VH_LINE_W-1:0] rtn_line[0:1];
  reg [1:0] rtn_line_late_pend;
  wire [VH_LINE_W-1:0] line_now0 = rtn_line_late_pend[0] ? rtn_line_late : rtn_line[0];
  wire [VH_LINE_W-1:0] line_now1 = rtn_line_late_pend[1] ? rtn_line_late : rtn_line[1];
  wire in_late = rtn_push && rtn_in_line_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtn_line_late_pend <= 2'b00;
    end else if (rtn_leave) begin
      rtn_line_late_pend <= {rtn_full[1] && in_late, !rtn_full[1] && in_late};
    end else if (rtn_push && !rtn_full[0]) begin
      rtn_line_late_pend <= {1'b0, in_late};
    end else begin
      rtn_line_late_pend <= {in_late, 1'b0};
    end
  end

  always @(posedge clk) begin
    if (rtn_leave) begin
      rtn_line[0] <= rtn_full[1] ? line_now1 : rtn_in_line;
      rtn_line[1] <= rtn_in_line;
    end else if (rtn_push && !rtn_full[0]) begin
      rtn_line[0] <= rtn_in_line;
    end else begin
      rtn_line[0] <= line_now0;
      rtn_line[1] <= rtn_push ? rtn_in_line : line_now1;
    end
  end

  assign mem_rtn_valid = rtn_out_valid;
  assign mem_rtn_data = rtn_out[VH_BEAT_W-1:0];
  assign mem_rtn_poison = rtn_out[VH_BEAT_W+:VH_PSN_W];
  assign mem_rtn_rresp = rtn_out[VH_BEAT_W+VH_PSN_W+:VH_AXI_RESP_W];
  assign mem_rtn_rid = rtn_out[VH_BEAT_W+VH_PSN_W+VH_AXI_RESP_W+:VH_AXI_ID_W];
  assign mem_rtn_served = rtn_out[BEAT_BIT-1];
  assign mem_rtn_line = line_now0;
  assign mem_rtn_beat = rtn_out[BEAT_BIT];
  assign mem_rtn_last = mem_rtn_beat;
  assign mem_rtn_trk = rtn_out[BEAT_BIT+1+:VH_TRK_W];
  assign mem_rtn_dst = rtn_out[RTN_W-1-:VH_DST_W];
  assign rtn_out_ready = (mem_rtn_dst == VH_DST_EGR) ? cmp_mem_rtn_ready : dbuf_mem_rtn_ready;
  wire rtn_pop = rtn_out_valid && rtn_out_ready;

  // Read completion: a buffer read once both beats are in the buffer, a streamed read once
  // its last beat is in the queue
  reg [VH_TRK_N-1:0] read_poison_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_poison_seen <= {VH_TRK_N{1'b0}};
      mem_trk_rd_done_valid <= 1'b0;
      mem_trk_rd_taken_valid <= 1'b0;
    end else begin
      if (rtn_pop && !mem_rtn_beat) read_poison_seen[mem_rtn_trk] <= |mem_rtn_poison;
      mem_trk_rd_done_valid <= rtn_pop && mem_rtn_beat && (mem_rtn_dst != VH_DST_EGR);
      mem_trk_rd_taken_valid <= rtn_push && rtn_in_beat && (rtn_in_dst == VH_DST_EGR) && !detach_in;
    end
  end

  always @(posedge clk) begin
    mem_trk_rd_done_trk <= mem_rtn_trk;
    mem_trk_rd_done_poison <= read_poison_seen[mem_rtn_trk] || (|mem_rtn_poison);
    mem_trk_rd_taken_trk <= rtn_in_trk;
  end

endmodule
