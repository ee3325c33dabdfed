// Read-return path of the LLC data array. A read beat passes stage B while its bank is
// accessed, stage A with the raw beat, and stage D with the corrected beat, and then goes onto
// the shared return bus. A beat with a corrected error, or a beat of a dirty line with an
// uncorrectable chunk, waits in a four-entry write-back queue until its bank has a free cycle,
// and new demand reads are held while the queue is in use, so no write-back is ever lost.
// Error events are reported from stage A. A beat read while an earlier read of it still
// waits to be written back reports nothing, and we keep the last few clean beats reported
// uncorrectable so that a second reader does not report them again. Scrub beats take the same
// stages but never reach the bus, and have a write-back register of their own.
`include "vh_widths.vh"

module vh_lld_rtn #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Read starts, beat 0 with its entry and beat 1 a cycle later
    input wire                 rd_start_valid,
    input wire [          1:0] rd_start_bank,
    input wire [    SET_W+1:0] rd_start_row,
    input wire [`VH_DST_W-1:0] rd_start_dst,
    input wire [`VH_BUF_W-1:0] rd_start_idx,
    input wire                 rd_start_dirty,
    input wire                 rd_beat1_valid,

    // Scrub beat reads
    input  wire                 rd_scrub_valid,
    input  wire [          1:0] rd_scrub_bank,
    input  wire [    SET_W+1:0] rd_scrub_row,
    input  wire                 rd_scrub_beat,
    input  wire                 rd_scrub_dirty,
    input  wire [`VH_WAY_N-1:0] scrub_written,
    output wire                 scrub_rtn_busy,
    output wire                 scrub_rtn_lost_valid,
    output wire [`VH_WAY_W-1:0] scrub_rtn_lost_way,

    // Bank outputs, bank 0 in the low bits
    input wire [4*292-1:0] bank_rdata,

    // Fill writes, watched so that a stale correction is never written back
    input wire             fill_write_valid,
    input wire [      1:0] fill_write_bank,
    input wire [SET_W+2:0] fill_write_addr,

    // Correction write-back
    input  wire                   fix_issue,
    output wire                   fix_valid,
    output wire [            1:0] fix_bank,
    output wire [      SET_W+2:0] fix_addr,
    output wire [`VH_BEAT_CW-1:0] fix_data,
    output wire                   fix_hold,
    input  wire                   scrub_fix_issue,
    output reg                    scrub_fix_valid,
    output reg  [            1:0] scrub_fix_bank,
    output reg  [      SET_W+2:0] scrub_fix_addr,
    output reg  [`VH_BEAT_CW-1:0] scrub_fix_data,

    // Return bus and reports
    output reg                  lld_rtn_valid,
    output reg [ `VH_DST_W-1:0] lld_rtn_dst,
    output reg [ `VH_BUF_W-1:0] lld_rtn_idx,
    output reg                  lld_rtn_beat,
    output reg                  lld_rtn_last,
    output reg [`VH_BEAT_W-1:0] lld_rtn_data,
    output reg [ `VH_PSN_W-1:0] lld_rtn_poison,
    output reg                  lld_cmp_unbook_valid,
    output reg                  lld_trk_rd_done_valid,
    output reg [ `VH_TRK_W-1:0] lld_trk_rd_done_trk,
    output reg                  lld_trk_rd_done_refetch,

    // RAS
    output reg                     lld_ev_valid,
    output reg [     `VH_EV_W-1:0] lld_ev_class,
    output reg [     `VH_PA_W-1:0] lld_ev_addr,
    output reg [   `VH_NODE_W-1:0] lld_ev_node,
    output reg [`VH_EV_INFO_W-1:0] lld_ev_info,
    output reg [     `VH_EV_N-1:0] lld_ev_cnt
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_W = 2;
  localparam ROW_W = SET_W - BANK_W + VH_WAY_W;
  // Destination code of a scrub beat, which has no receiver
  localparam [VH_DST_W-1:0] DST_SCRUB = 2'd3;

  // Stage B holds the read while the bank is accessed
  reg b_valid;
  reg b_beat;
  reg [BANK_W-1:0] b_bank;
  reg [ROW_W-1:0] b_row;
  reg [VH_DST_W-1:0] b_dst;
  reg [VH_BUF_W-1:0] b_idx;
  reg b_dirty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid <= 1'b0;
    else b_valid <= rd_start_valid || rd_beat1_valid || rd_scrub_valid;
  end

  always @(posedge clk) begin
    if (rd_start_valid) begin
      b_beat  <= 1'b0;
      b_bank  <= rd_start_bank;
      b_row   <= rd_start_row;
      b_dst   <= rd_start_dst;
      b_idx   <= rd_start_idx;
      b_dirty <= rd_start_dirty;
    end else if (rd_beat1_valid) begin
      b_beat <= 1'b1;
    end else if (rd_scrub_valid) begin
      b_beat  <= rd_scrub_beat;
      b_bank  <= rd_scrub_bank;
      b_row   <= rd_scrub_row;
      b_dst   <= DST_SCRUB;
      b_idx   <= {VH_BUF_W{1'b0}};
      b_dirty <= rd_scrub_dirty;
    end
  end

  // Stage A holds the raw beat at the RAM output
  reg a_valid;
  reg a_beat;
  reg [BANK_W-1:0] a_bank;
  reg [ROW_W-1:0] a_row;
  reg [VH_DST_W-1:0] a_dst;
  reg [VH_BUF_W-1:0] a_idx;
  reg a_dirty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else a_valid <= b_valid;
  end

  always @(posedge clk) begin
    a_beat  <= b_beat;
    a_bank  <= b_bank;
    a_row   <= b_row;
    a_dst   <= b_dst;
    a_idx   <= b_idx;
    a_dirty <= b_dirty;
  end

  // Decode
  wire [VH_BEAT_CW-1:0] a_raw = bank_rdata[a_bank*VH_BEAT_CW+:VH_BEAT_CW];
  wire [VH_BEAT_W-1:0] a_data;
  wire [VH_PSN_W-1:0] a_poison_raw;
  wire [VH_CHUNK_N-1:0] a_ce;
  wire [VH_CHUNK_N-1:0] a_ue;
  wire [VH_CHUNK_N*VH_ECC_W-1:0] a_syn;

  vh_secded_beat_dec u_dec (
      .beat_coded_i(a_raw),
      .beat_data_o(a_data),
      .beat_poison_o(a_poison_raw),
      .beat_ce_o(a_ce),
      .beat_ue_o(a_ue),
      .beat_syndrome_o(a_syn)
  );

  // Stage D holds the corrected beat
  reg d_valid;
  reg d_beat;
  reg [BANK_W-1:0] d_bank;
  reg [ROW_W-1:0] d_row;
  reg [VH_DST_W-1:0] d_dst;
  reg [VH_BUF_W-1:0] d_idx;
  reg d_dirty;
  reg [VH_BEAT_W-1:0] d_data;
  reg [VH_PSN_W-1:0] d_poison;
  reg d_ue;
  reg d_drop;

  wire a_any_ue = |a_ue;
  wire a_wb = ((|a_ce) && !a_any_ue) || (a_dirty && a_any_ue);
  wire a_scrub = a_dst == DST_SCRUB;
  wire d_scrub = d_dst == DST_SCRUB;
  // Only a clean line read for a tracker is dropped, since victim reads are always dirty
  wire line_refetch = d_valid && !d_scrub && !d_beat && !d_dirty && (d_ue || a_any_ue);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      d_drop  <= 1'b0;
    end else begin
      d_valid <= a_valid;
      if (d_valid && !d_beat) d_drop <= line_refetch;
    end
  end

  always @(posedge clk) begin
    d_beat   <= a_beat;
    d_bank   <= a_bank;
    d_row    <= a_row;
    d_dst    <= a_dst;
    d_idx    <= a_idx;
    d_dirty  <= a_dirty;
    d_data   <= a_data;
    d_poison <= a_poison_raw | a_ue;
    d_ue     <= a_any_ue;
  end

  // Write-back capture
  // A fill decided once the read has left the port mux lands after the read, so every stage
  // from B on, and the pending write-back, watches the fill writes.
  wire b_filled = fill_write_valid && (fill_write_bank == b_bank)
      && (fill_write_addr == {b_row, b_beat});
  wire a_filled = fill_write_valid && (fill_write_bank == a_bank)
      && (fill_write_addr == {a_row, a_beat});
  wire d_filled = fill_write_valid && (fill_write_bank == d_bank)
      && (fill_write_addr == {d_row, d_beat});
  wire scrub_fix_filled = fill_write_valid && (fill_write_bank == scrub_fix_bank)
      && (fill_write_addr == scrub_fix_addr);
  reg a_stale;
  reg d_stale;
  reg d_fix;
  reg d_scrub_fix;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_stale <= 1'b0;
      d_stale <= 1'b0;
      d_fix <= 1'b0;
      d_scrub_fix <= 1'b0;
    end else begin
      a_stale <= b_filled;
      d_stale <= a_stale || a_filled;
      // A beat of a dirty line is also written back when a chunk is uncorrectable, with that
      // chunk poisoned and fresh check bits
      d_fix <= a_valid && !a_scrub && a_wb;
      d_scrub_fix <= a_valid && a_scrub && a_wb;
    end
  end

  wire [VH_BEAT_CW-1:0] fix_coded;
  vh_secded_beat_enc u_fix_enc (
      .beat_data_i  (d_data),
      .beat_poison_i(d_poison),
      .beat_coded_o (fix_coded)
  );

  // Write-back queue
  // A demand read starts only while the queue is empty and stage D holds no write-back, so the
  // beats then in stages B and A and the two of the new line need at most four entries. An
  // entry whose row a fill writes is marked stale and leaves the queue without a bank write.
  localparam FIX_N = 4;
  localparam FIX_W = 2;
  reg [BANK_W-1:0] fixq_bank[0:FIX_N-1];
  reg [ROW_W:0] fixq_addr[0:FIX_N-1];
  reg [VH_BEAT_CW-1:0] fixq_data[0:FIX_N-1];
  reg [FIX_N-1:0] fixq_stale;
  reg [FIX_W-1:0] fixq_head;
  reg [FIX_W-1:0] fixq_tail;
  reg [FIX_W:0] fixq_count;
  reg [FIX_N-1:0] fixq_filled;

  wire fixq_any = fixq_count != {(FIX_W + 1) {1'b0}};
  wire fix_load = d_valid && d_fix && !d_stale && !d_filled;
  wire fixq_pop = fixq_any && (fixq_stale[fixq_head] || fix_issue);

  assign fix_valid = fixq_any && !fixq_stale[fixq_head];
  assign fix_bank  = fixq_bank[fixq_head];
  assign fix_addr  = fixq_addr[fixq_head];
  assign fix_data  = fixq_data[fixq_head];
  assign fix_hold  = fixq_any || d_fix;

  always @* begin : fixq_fill_compare
    integer f;
    for (f = 0; f < FIX_N; f = f + 1) begin
      fixq_filled[f] = fill_write_valid && (fill_write_bank == fixq_bank[f])
          && (fill_write_addr == fixq_addr[f]);
    end
  end

  always @(posedge clk or negedge rst_n) begin : fixq_state
    integer f;
    if (!rst_n) begin
      fixq_head  <= {FIX_W{1'b0}};
      fixq_tail  <= {FIX_W{1'b0}};
      fixq_count <= {(FIX_W + 1) {1'b0}};
      fixq_stale <= {FIX_N{1'b0}};
    end else begin
      if (fix_load) fixq_tail <= fixq_tail + 1'b1;
      if (fixq_pop) fixq_head <= fixq_head + 1'b1;
      fixq_count <= fixq_count + {{FIX_W{1'b0}}, fix_load} - {{FIX_W{1'b0}}, fixq_pop};
      for (f = 0; f < FIX_N; f = f + 1) begin
        if (fix_load && (fixq_tail == f[FIX_W-1:0])) fixq_stale[f] <= 1'b0;
        else if (fixq_filled[f]) fixq_stale[f] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : fixq_fields
    integer f;
    for (f = 0; f < FIX_N; f = f + 1) begin
      if (fix_load && (fixq_tail == f[FIX_W-1:0])) begin
        fixq_bank[f] <= d_bank;
        fixq_addr[f] <= {d_row, d_beat};
        fixq_data[f] <= fix_coded;
      end
    end
  end

  // Scrub write-back
  // The engine starts a beat only when this register is empty and no scrub beat is in the
  // stages, so a load never finds it full. A way written since the pass is left alone.
  wire scrub_fix_load = d_valid && d_scrub_fix && !d_stale && !d_filled
      && !scrub_written[d_row[VH_WAY_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_fix_valid <= 1'b0;
    else if (scrub_fix_load) scrub_fix_valid <= 1'b1;
    else if (scrub_fix_issue || scrub_fix_filled) scrub_fix_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (scrub_fix_load) begin
      scrub_fix_bank <= d_bank;
      scrub_fix_addr <= {d_row, d_beat};
      scrub_fix_data <= fix_coded;
    end
  end

  // Repeat reads
  // A beat read before the write-back of an earlier read of it has reached the bank holds the
  // error that the earlier read reported. We compare the beat in stage B, the last cycle in
  // which the bank can have been read, against every write-back that is still to be written,
  // and the beat then reports nothing in stage A.
  wire [  ROW_W:0] b_addr = {b_row, b_beat};
  reg  [FIX_N-1:0] fixq_live;
  reg  [FIX_N-1:0] fixq_same;
  always @* begin : repeat_compare
    integer f;
    for (f = 0; f < FIX_N; f = f + 1) begin
      fixq_live[f] = (f[FIX_W-1:0] - fixq_head) < fixq_count[FIX_W-1:0] || (fixq_count == FIX_N);
      fixq_same[f] = fixq_live[f] && !fixq_stale[f] && (fixq_bank[f] == b_bank)
          && (fixq_addr[f] == b_addr);
    end
  end

  wire b_repeat = (|fixq_same)
      || (scrub_fix_valid && (scrub_fix_bank == b_bank) && (scrub_fix_addr == b_addr))
      || (d_valid && (d_fix || d_scrub_fix) && (d_bank == b_bank) && ({d_row, d_beat} == b_addr))
      || (a_valid && a_wb && (a_bank == b_bank) && ({a_row, a_beat} == b_addr));
  reg a_repeat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_repeat <= 1'b0;
    else a_repeat <= b_valid && b_repeat;
  end

  // Scrub results
  assign scrub_rtn_busy = (b_valid && (b_dst == DST_SCRUB)) || (a_valid && a_scrub)
      || (d_valid && d_scrub);
  assign scrub_rtn_lost_valid = d_valid && d_scrub && d_ue && !d_dirty;
  assign scrub_rtn_lost_way = d_row[VH_WAY_W-1:0];

  // Return bus
  wire d_send = d_valid && !d_scrub && (d_beat ? !d_drop : !line_refetch);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lld_rtn_valid <= 1'b0;
      lld_cmp_unbook_valid <= 1'b0;
      lld_trk_rd_done_valid <= 1'b0;
    end else begin
      lld_rtn_valid <= d_send;
      lld_cmp_unbook_valid <= line_refetch && (d_dst == VH_DST_EGR);
      lld_trk_rd_done_valid <= d_valid && d_beat && !d_scrub && (d_dst != VH_DST_WQ);
    end
  end

  always @(posedge clk) begin
    lld_rtn_dst <= d_dst;
    lld_rtn_idx <= d_idx;
    lld_rtn_beat <= d_beat;
    lld_rtn_last <= d_beat;
    lld_rtn_data <= d_data;
    lld_rtn_poison <= d_poison;
    lld_trk_rd_done_trk <= d_idx[VH_TRK_W-1:0];
    lld_trk_rd_done_refetch <= d_drop;
  end

  // Clean beats already reported uncorrectable
  // A clean line stays bad until it is dropped and its way filled again, so the scrubber and a
  // demand read can both find it. We keep the last UE_N such beats, drop a second report of
  // one, and forget a beat once a fill writes its row.
  localparam UE_N = 4;
  localparam UE_W = 2;
  reg [UE_N-1:0] ue_valid;
  reg [BANK_W-1:0] ue_bank[0:UE_N-1];
  reg [ROW_W-1:0] ue_row[0:UE_N-1];
  reg [UE_N-1:0] ue_beat;
  reg [UE_W-1:0] ue_next;
  reg [UE_N-1:0] ue_match;
  reg [UE_N-1:0] ue_filled;

  always @* begin : ue_compare
    integer u;
    for (u = 0; u < UE_N; u = u + 1) begin
      ue_match[u] = ue_valid[u] && (ue_bank[u] == a_bank) && (ue_row[u] == a_row)
          && (ue_beat[u] == a_beat);
      ue_filled[u] = fill_write_valid && (fill_write_bank == ue_bank[u])
          && (fill_write_addr[ROW_W:1] == ue_row[u]);
    end
  end

  wire a_clean_ue = a_valid && a_any_ue && !a_dirty;
  wire ue_repeat = a_clean_ue && (|ue_match);
  wire ue_insert = a_clean_ue && !(|ue_match) && !a_stale && !a_filled;

  always @(posedge clk or negedge rst_n) begin : ue_state
    integer u;
    if (!rst_n) begin
      ue_valid <= {UE_N{1'b0}};
      ue_next  <= {UE_W{1'b0}};
    end else begin
      for (u = 0; u < UE_N; u = u + 1) begin
        if (ue_insert && (ue_next == u[UE_W-1:0])) ue_valid[u] <= 1'b1;
        else if (ue_filled[u]) ue_valid[u] <= 1'b0;
      end
      if (ue_insert) ue_next <= ue_next + 1'b1;
    end
  end

  always @(posedge clk) begin : ue_fields
    integer u;
    for (u = 0; u < UE_N; u = u + 1) begin
      if (ue_insert && (ue_next == u[UE_W-1:0])) begin
        ue_bank[u] <= a_bank;
        ue_row[u]  <= a_row;
        ue_beat[u] <= a_beat;
      end
    end
  end

  // Error events
  reg [1:0] ev_chunk;
  reg ev_chunk_found;
  always @* begin : event_chunk
    integer k;
    ev_chunk = 2'd0;
    ev_chunk_found = 1'b0;
    for (k = 0; k < VH_CHUNK_N; k = k + 1) begin
      if (!ev_chunk_found && (a_any_ue ? a_ue[k] : a_ce[k])) begin
        ev_chunk = k[1:0];
        ev_chunk_found = 1'b1;
      end
    end
  end

  wire ev_ce = a_valid && (|a_ce) && !ue_repeat && !a_repeat;
  wire ev_ue = a_valid && a_any_ue && !ue_repeat && !a_repeat;
  wire [SET_W-1:0] a_set = {a_row[VH_WAY_W+:SET_W-BANK_W], a_bank};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lld_ev_valid <= 1'b0;
      lld_ev_cnt   <= {VH_EV_N{1'b0}};
    end else begin
      lld_ev_valid <= ev_ce || ev_ue;
      lld_ev_cnt <= {VH_EV_N{1'b0}};
      lld_ev_cnt[VH_EV_LLD_CE] <= ev_ce;
      lld_ev_cnt[VH_EV_LLD_UE] <= ev_ue;
    end
  end

  always @(posedge clk) begin
    lld_ev_class <= ev_ue ? VH_EV_LLD_UE : VH_EV_LLD_CE;
    lld_ev_addr <= {{(VH_PA_W - VH_SLA_LSB - SET_W) {1'b0}}, a_set, {VH_SLA_LSB{1'b0}}};
    lld_ev_node <= {VH_NODE_W{1'b0}};
    lld_ev_info <= {
      a_row[VH_WAY_W-1:0], 1'b0, a_beat, ev_chunk, a_syn[ev_chunk*VH_ECC_W+:VH_ECC_W]
    };
  end

endmodule
