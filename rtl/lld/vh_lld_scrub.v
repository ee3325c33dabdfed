// Scrub engine of the LLC data array. The P4 of a scrub pass hands over one set with the
// ways to read and their dirty bits, and we read every beat of those ways, one beat at a time,
// in cycles that no demand access wants. A demand write that reaches a way after the pass
// cancels whatever is left for that way. When nothing is left we report the clean ways that
// held an uncorrectable chunk, which the RAS unit drops through a second pass.
`include "vh_widths.vh"

module vh_lld_scrub #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Pass from the tag stage
    input wire                 llt_lld_scrub_valid,
    input wire [    SET_W-1:0] llt_lld_scrub_set,
    input wire [`VH_WAY_N-1:0] llt_lld_scrub_ways,
    input wire [`VH_WAY_N-1:0] llt_lld_scrub_dirty,

    // Demand writes decided at P4
    input wire                 dir_p4_lld_wr_valid,
    input wire [    SET_W-1:0] dir_p4_lld_wr_set,
    input wire [`VH_WAY_W-1:0] dir_p4_lld_wr_way,

    // Beat reads
    output wire             scrub_rd_valid,
    output wire [      1:0] scrub_rd_bank,
    output wire [SET_W+1:0] scrub_rd_row,
    output wire             scrub_rd_beat,
    output wire             scrub_rd_dirty,
    input  wire             scrub_rd_start,

    // Results from the read-return path
    input  wire                 scrub_rtn_busy,
    input  wire                 scrub_rtn_lost_valid,
    input  wire [`VH_WAY_W-1:0] scrub_rtn_lost_way,
    input  wire                 scrub_fix_valid,
    output reg  [`VH_WAY_N-1:0] scrub_written,

    // End of the data part
    output reg                 lld_ras_scrub_done,
    output reg [`VH_WAY_N-1:0] lld_ras_scrub_drop
);

  localparam WAY_N = 16;
  localparam WAY_W = 4;
  localparam BEAT_N = 2 * WAY_N;
  localparam BEAT_IDX_W = WAY_W + 1;

  reg scrub_active;
  reg [SET_W-1:0] scrub_set;
  reg [BEAT_N-1:0] scrub_left;
  reg [WAY_N-1:0] scrub_dirty;

  // Beats left, with the next pick and the any-left flag kept in flops. They are found from
  // the next value of the beat mask, because the read start arrives late in the cycle and
  // the address of the next beat goes straight to the data bank ports.
  reg [BEAT_IDX_W-1:0] next_pick;
  reg scrub_any;
  reg [BEAT_N-1:0] left_next;
  reg [BEAT_IDX_W-1:0] pick_next;
  always @* begin : pick_beat
    integer k;
    pick_next = {BEAT_IDX_W{1'b0}};
    for (k = BEAT_N - 1; k >= 0; k = k - 1) if (left_next[k]) pick_next = k[BEAT_IDX_W-1:0];
  end

  wire [WAY_W-1:0] next_way = next_pick[BEAT_IDX_W-1:1];

  assign scrub_rd_valid = scrub_active && scrub_any;
  assign scrub_rd_bank  = scrub_set[1:0];
  assign scrub_rd_row   = {scrub_set[SET_W-1:2], next_way};
  assign scrub_rd_beat  = next_pick[0];
  assign scrub_rd_dirty = scrub_dirty[next_way];

  // A demand write to a way of the set clears both its beats
  wire wr_hit = scrub_active && dir_p4_lld_wr_valid && (dir_p4_lld_wr_set == scrub_set);
  wire [WAY_N-1:0] wr_way_bit = wr_hit ? (16'd1 << dir_p4_lld_wr_way) : 16'd0;
  reg [BEAT_N-1:0] wr_beat_bits;
  always @* begin : written_beats
    integer w;
    for (w = 0; w < WAY_N; w = w + 1) begin
      wr_beat_bits[2*w]   = wr_way_bit[w];
      wr_beat_bits[2*w+1] = wr_way_bit[w];
    end
  end

  wire [BEAT_N-1:0] start_bit = scrub_rd_start ? ({{(BEAT_N - 1) {1'b0}}, 1'b1} << next_pick) :
      {BEAT_N{1'b0}};
  wire lost_keep = scrub_rtn_lost_valid && !scrub_written[scrub_rtn_lost_way]
      && !wr_way_bit[scrub_rtn_lost_way];
  wire finish = scrub_active && !scrub_any && !scrub_rtn_busy && !scrub_fix_valid;

  reg [BEAT_N-1:0] ways_beats;
  always @* begin : command_beats
    integer w;
    for (w = 0; w < WAY_N; w = w + 1) begin
      ways_beats[2*w]   = llt_lld_scrub_ways[w];
      ways_beats[2*w+1] = llt_lld_scrub_ways[w];
    end
  end

  always @* begin
    if (llt_lld_scrub_valid) left_next = ways_beats;
    else left_next = scrub_left & ~start_bit & ~wr_beat_bits;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_active <= 1'b0;
      scrub_left <= {BEAT_N{1'b0}};
      scrub_any <= 1'b0;
      next_pick <= {BEAT_IDX_W{1'b0}};
      scrub_written <= {WAY_N{1'b0}};
      lld_ras_scrub_done <= 1'b0;
      lld_ras_scrub_drop <= {WAY_N{1'b0}};
    end else begin
      lld_ras_scrub_done <= finish;
      scrub_left <= left_next;
      scrub_any <= |left_next;
      next_pick <= pick_next;
      if (llt_lld_scrub_valid) begin
        scrub_active <= 1'b1;
        scrub_written <= {WAY_N{1'b0}};
        lld_ras_scrub_drop <= {WAY_N{1'b0}};
      end else begin
        if (finish) scrub_active <= 1'b0;
        scrub_written <= scrub_written | wr_way_bit;
        if (lost_keep) lld_ras_scrub_drop[scrub_rtn_lost_way] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (llt_lld_scrub_valid) begin
      scrub_set   <= llt_lld_scrub_set;
      scrub_dirty <= llt_lld_scrub_dirty;
    end
  end

endmodule
