// Write side of the line buffers. Each cycle up to three writes compete for the two halves:
// a registered LLC return, the head of the inbound queue, and either a queued memory return or
// an ALU write. Writer data must land in the half opposite the beat's fill data and the other
// way round, so placement works out a half for each write in priority order, and the beat
// state records where each kind of data lives. The shared memory and ALU slot goes ahead of
// the inbound queue once it has waited, and then holds new LLC reads into the buffers, which
// bounds its wait.
`include "vh_widths.vh"

module vh_dbuf_place (
    input wire clk,
    input wire rst_n,

    // Inbound queue head
    input  wire                  iq_valid,
    input  wire [           7:0] iq_addr,
    input  wire [           1:0] iq_wkind,
    input  wire [`VH_BEAT_W-1:0] iq_data,
    input  wire [ `VH_PSN_W-1:0] iq_poison,
    input  wire [  `VH_BE_W-1:0] iq_be,
    input  wire                  iq_arm_kept,
    output wire                  iq_pop,

    // Clears and closes
    input wire [  `VH_BUF_N-1:0] clr_dec,
    input wire [2*`VH_BUF_N-1:0] close_wr_beat,
    input wire [2*`VH_BUF_N-1:0] close_fill_beat,
    input wire                   trk_dbuf_close_valid,
    input wire [  `VH_TRK_W-1:0] trk_dbuf_close_trk,

    // Memory reads into a buffer and their detach at a timeout
    input wire                 dir_p4_mem_rd_valid,
    input wire [`VH_TRK_W-1:0] dir_p4_mem_rd_trk,
    input wire [`VH_DST_W-1:0] dir_p4_mem_rd_dst,
    input wire                 dir_p4_poison_valid,
    input wire [`VH_TRK_W-1:0] dir_p4_poison_trk,
    input wire                 trk_mem_detach_valid,
    input wire [`VH_TRK_W-1:0] trk_mem_detach_trk,

    // LLC returns; beats carry their own beat number
    input wire                  lld_rtn_valid,
    input wire [ `VH_DST_W-1:0] lld_rtn_dst,
    input wire [ `VH_BUF_W-1:0] lld_rtn_idx,
    input wire                  lld_rtn_beat,
    input wire [`VH_BEAT_W-1:0] lld_rtn_data,
    input wire [ `VH_PSN_W-1:0] lld_rtn_poison,

    // Memory returns
    input  wire                  mem_rtn_valid,
    input  wire [ `VH_DST_W-1:0] mem_rtn_dst,
    input  wire [ `VH_TRK_W-1:0] mem_rtn_trk,
    input  wire                  mem_rtn_beat,
    input  wire [`VH_BEAT_W-1:0] mem_rtn_data,
    input  wire [ `VH_PSN_W-1:0] mem_rtn_poison,
    output wire                  dbuf_mem_rtn_ready,
    output wire                  mem_late,

    // ALU writes
    input  wire                  amo_dbuf_wr_valid,
    input  wire [ `VH_TRK_W-1:0] amo_dbuf_wr_trk,
    input  wire                  amo_dbuf_wr_beat,
    input  wire [`VH_BEAT_W-1:0] amo_dbuf_wr_data,
    input  wire [ `VH_PSN_W-1:0] amo_dbuf_wr_poison,
    output wire                  dbuf_amo_wr_ready,

    // LLC reads into the buffers wait while this is high
    output reg dbuf_lld_hold,

    // Write ports of the two halves
    output reg [1:0] wr_en,
    output reg [15:0] wr_addr,
    output reg [2*`VH_BBEAT_CW-1:0] wr_code,

    // Beat state, and the memory beats still queued
    output reg  [2*`VH_BUF_N-1:0] bs_wr,
    output reg  [2*`VH_BUF_N-1:0] bs_wr_half,
    output reg  [2*`VH_BUF_N-1:0] bs_wr_full,
    output reg  [2*`VH_BUF_N-1:0] bs_fill,
    output reg  [2*`VH_BUF_N-1:0] bs_fill_half,
    // A beat closed as missing reads as data 0 with every chunk poisoned until real data lands
    output reg  [2*`VH_BUF_N-1:0] bs_wr_psn,
    output reg  [2*`VH_BUF_N-1:0] bs_fill_psn,
    output wire                   mq_valid,
    output wire [            1:0] mq_level,
    output wire [            7:0] mq_head_addr,
    output reg  [            7:0] mq_tail_addr
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_dbuf.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Write candidates, highest priority first. Memory returns and ALU writes share the last
  // placement slot. A queued memory return goes first, but an ALU write passed over once takes
  // the next turn, so a steady stream of memory returns cannot hold off an atomic.
  localparam CAND_N = 4;
  localparam SLOT_N = 3;
  localparam [1:0] C_LLD = 2'd0;
  localparam [1:0] C_ING = 2'd1;
  localparam [1:0] C_MEM = 2'd2;
  localparam [1:0] C_ALU = 2'd3;

  // Memory fill per tracker buffer: the beats of an issued fill not yet taken in. A close (the
  // timeout's memory detach or a buffer close) marks them missing, and a memory beat whose bit
  // is clear is late and dropped.
  reg [1:0] mf_wait[0:VH_TRK_N-1];
  wire mem_for_buf = mem_rtn_valid && (mem_rtn_dst == VH_DST_BUF);
  wire [1:0] mem_beat_bit = mem_rtn_beat ? 2'b10 : 2'b01;
  wire mem_live = (mf_wait[mem_rtn_trk] & mem_beat_bit) != 2'b00;
  wire mem_take = mem_for_buf && mem_live && dbuf_mem_rtn_ready;
  assign mem_late = mem_for_buf && !mem_live && dbuf_mem_rtn_ready;

  wire mf_issue_valid = dir_p4_mem_rd_valid && (dir_p4_mem_rd_dst == VH_DST_BUF);
  wire [VH_TRK_N-1:0] mf_issue = mf_issue_valid ? trk_dec(dir_p4_mem_rd_trk) : {VH_TRK_N{1'b0}};
  wire [VH_TRK_N-1:0] detach_dec = trk_mem_detach_valid ? trk_dec(
      trk_mem_detach_trk
  ) : {VH_TRK_N{1'b0}};
  wire [VH_TRK_N-1:0] close_dec = trk_dbuf_close_valid ? trk_dec(
      trk_dbuf_close_trk
  ) : {VH_TRK_N{1'b0}};
  wire [VH_TRK_N-1:0] mf_close = detach_dec | close_dec;
  wire [VH_TRK_N-1:0] mf_take = mem_take ? trk_dec(mem_rtn_trk) : {VH_TRK_N{1'b0}};

  // A beat taken in the cycle of the close counts as delivered
  reg [BEAT_N-1:0] close_mem_beat;
  integer t;

  always @* begin
    close_mem_beat = {BEAT_N{1'b0}};
    for (t = 0; t < VH_TRK_N; t = t + 1) begin
      if (mf_close[t] && !clr_dec[t] && !mf_issue[t])
        close_mem_beat[2*t+:2] = mf_wait[t] & ~(mf_take[t] ? mem_beat_bit : 2'b00);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < VH_TRK_N; t = t + 1) mf_wait[t] <= 2'b00;
    end else begin
      for (t = 0; t < VH_TRK_N; t = t + 1) begin
        if (clr_dec[t] || (mf_close[t] && !mf_issue[t])) mf_wait[t] <= 2'b00;
        else if (mf_issue[t]) mf_wait[t] <= 2'b11;
        else if (mf_take[t]) mf_wait[t] <= mf_wait[t] & ~mem_beat_bit;
      end
    end
  end

  // Memory returns wait here; RREADY follows the free space
  localparam MQ_W = BA_W + VH_PSN_W + VH_BEAT_W;

  wire mq_pop;
  wire [MQ_W-1:0] mq_head;
  wire mem_push = mem_for_buf && mem_live;

  vh_fifo #(
      .W(MQ_W),
      .DEPTH(2)
  ) u_mem_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(mem_push),
      .fifo_in_ready(dbuf_mem_rtn_ready),
      .fifo_in_data({1'b0, mem_rtn_trk, mem_rtn_beat, mem_rtn_poison, mem_rtn_data}),
      .fifo_out_valid(mq_valid),
      .fifo_out_ready(mq_pop),
      .fifo_out_data(mq_head),
      .fifo_level(mq_level)
  );

  // The second queued beat is the last one taken in
  assign mq_head_addr = mq_head[VH_BEAT_W+VH_PSN_W+:BA_W];

  always @(posedge clk) begin
    if (mem_take) mq_tail_addr <= {1'b0, mem_rtn_trk, mem_rtn_beat};
  end

  // LLC returns are booked, so they are registered and written the next cycle
  reg lr_valid;
  reg [BA_W-1:0] lr_addr;
  reg [VH_BEAT_W-1:0] lr_data;
  reg [VH_PSN_W-1:0] lr_poison;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lr_valid <= 1'b0;
    else lr_valid <= lld_rtn_valid && (lld_rtn_dst == VH_DST_BUF);
  end

  always @(posedge clk) begin
    lr_addr   <= {lld_rtn_idx, lld_rtn_beat};
    lr_data   <= lld_rtn_data;
    lr_poison <= lld_rtn_poison;
  end

  // Turn of the shared candidate
  reg  alu_turn;
  wire alu_first = amo_dbuf_wr_valid && (alu_turn || !mq_valid);

  // Age of the shared candidate. After SHARED_AGE refused cycles it is placed ahead of the
  // inbound queue, and if an LLC return still takes the half it needs, new LLC reads into the
  // buffers are held until it lands. A read started before the hold returns its second beat
  // here six cycles later, so the slot is refused at most SHARED_AGE + 7 cycles in a row.
  localparam SHARED_AGE = 4;
  localparam AGE_W = 3;
  reg [AGE_W-1:0] shared_age;
  reg shared_aged;

  // Candidate table. A free write prefers the half picked by its beat address, so the
  // writer halves of different buffers spread over both halves and their later fills rarely
  // compete for one.
  reg [SLOT_N-1:0] cand_valid;
  reg [BA_W-1:0] cand_addr[0:CAND_N-1];
  reg [1:0] cand_kind[0:CAND_N-1];
  reg [VH_BEAT_W-1:0] cand_data[0:CAND_N-1];
  reg [VH_PSN_W-1:0] cand_poison[0:CAND_N-1];
  reg [VH_BE_W-1:0] cand_strb[0:CAND_N-1];
  reg [CAND_N-1:0] cand_pref;

  always @* begin
    cand_valid[C_LLD]  = lr_valid;
    cand_addr[C_LLD]   = lr_addr;
    cand_kind[C_LLD]   = WK_FILL;
    cand_data[C_LLD]   = lr_data;
    cand_poison[C_LLD] = lr_poison;
    cand_strb[C_LLD]   = {VH_BE_W{1'b0}};
    cand_pref[C_LLD]   = lr_addr[1] ^ lr_addr[0];

    cand_valid[C_ING]  = iq_valid;
    cand_addr[C_ING]   = iq_addr;
    cand_kind[C_ING]   = iq_wkind;
    cand_data[C_ING]   = iq_data;
    cand_poison[C_ING] = iq_poison;
    cand_strb[C_ING]   = (iq_wkind == WK_WRITER) ? iq_be : {VH_BE_W{1'b0}};
    cand_pref[C_ING]   = iq_addr[1] ^ iq_addr[0];

    cand_valid[C_MEM]  = mq_valid || amo_dbuf_wr_valid;
    cand_addr[C_MEM]   = mq_head_addr;
    cand_kind[C_MEM]   = WK_FILL;
    cand_data[C_MEM]   = mq_head[VH_BEAT_W-1:0];
    cand_poison[C_MEM] = mq_head[VH_BEAT_W+:VH_PSN_W];
    cand_strb[C_MEM]   = {VH_BE_W{1'b0}};
    cand_pref[C_MEM]   = mq_head_addr[1] ^ mq_head_addr[0];

    cand_addr[C_ALU]   = {1'b0, amo_dbuf_wr_trk, amo_dbuf_wr_beat};
    cand_kind[C_ALU]   = WK_ALU;
    cand_data[C_ALU]   = amo_dbuf_wr_data;
    cand_poison[C_ALU] = amo_dbuf_wr_poison;
    cand_strb[C_ALU]   = {VH_BE_W{1'b0}};
    cand_pref[C_ALU]   = 1'b1;
  end

  // Only a queued beat can go stale
  wire [CAND_N-1:0] cand_live = {2'b11, iq_arm_kept, 1'b1};

  // Beat state needs. Writer data must avoid the half holding fill data and the other way
  // round; a fill over a fully written beat is dropped. An ALU write needs nothing. A need is
  // coded as {fixed, half}, with the unused code for a free write's half 1 marking a drop.
  localparam [1:0] NEED_FREE = 2'd0;
  localparam [1:0] NEED_DROP = 2'd1;

  // The need of every beat as a writer and as a fill comes straight from the beat state, so
  // the lookup by a late address is one AND-OR of a decoded address per code bit.
  wire [BEAT_N-1:0] writer_fixed = bs_fill;
  wire [BEAT_N-1:0] writer_low = bs_fill & ~bs_fill_half;
  wire [BEAT_N-1:0] fill_fixed = bs_wr & ~bs_wr_full;
  wire [BEAT_N-1:0] fill_low = bs_wr & (bs_wr_full | ~bs_wr_half);

  reg [1:0] cand_need[0:CAND_N-1];
  reg [BEAT_N-1:0] hit;
  integer q;

  always @* begin
    for (q = 0; q < CAND_N; q = q + 1) begin
      hit = beat_dec(cand_addr[q]);
      case (cand_kind[q])
        WK_WRITER: cand_need[q] = {|(hit & writer_fixed), |(hit & writer_low)};
        WK_FILL:   cand_need[q] = {|(hit & fill_fixed), |(hit & fill_low)};
        WK_OPND:   cand_need[q] = NEED_DROP;
        default:   cand_need[q] = NEED_FREE;
      endcase
      if (!cand_live[q]) cand_need[q] = NEED_DROP;
    end
  end

  // Placement is tried for every owner of the shared slot (the queue head in way 0, the ALU
  // write in way 1) and every need of the inbound head. alu_first follows the late
  // amo_dbuf_wr_valid, and the inbound head's need comes from a beat state lookup by an
  // input address, so neither is allowed to start the placement chain. Both pick a trial at
  // the end instead. The ALU way is only used with alu_first set, and the queue head way
  // only with it clear, so each takes the valid of its own write.
  wire [  SLOT_N-1:0] trial_place[0:7];
  wire [  SLOT_N-1:0] trial_drop [0:7];
  wire [  SLOT_N-1:0] trial_half [0:7];
  wire [2*SLOT_N-1:0] trial_land [0:7];

  genvar gw;
  genvar gn;
  generate
    for (gw = 0; gw < 2; gw = gw + 1) begin : g_way
      for (gn = 0; gn < 4; gn = gn + 1) begin : g_need
        localparam [1:0] SHARED = C_MEM + gw;
        localparam [1:0] NEED = gn;

        // Slot table
        reg [SLOT_N-1:0] valid;
        reg [BA_W-1:0] addr[0:SLOT_N-1];
        reg [1:0] kind[0:SLOT_N-1];
        reg [1:0] need[0:SLOT_N-1];
        reg [SLOT_N-1:0] fixed;
        reg [SLOT_N-1:0] half;
        reg [SLOT_N-1:0] drop;
        reg [SLOT_N-1:0] pref;
        integer s;

        always @* begin
          for (s = 0; s < SLOT_N; s = s + 1) begin
            valid[s] = cand_valid[s];
            addr[s]  = cand_addr[s];
            kind[s]  = cand_kind[s];
          end
          valid[C_MEM] = (SHARED == C_ALU) || mq_valid;
          addr[C_MEM]  = cand_addr[SHARED];
          kind[C_MEM]  = cand_kind[SHARED];

          need[C_LLD]  = cand_need[C_LLD];
          need[C_ING]  = NEED;
          need[C_MEM]  = cand_need[SHARED];
          for (s = 0; s < SLOT_N; s = s + 1) begin
            fixed[s] = need[s][1];
            half[s]  = need[s][0];
            drop[s]  = need[s] == NEED_DROP;
          end
        end

        // A write free to take either half leaves the half that the next waiting write needs,
        // or a steady LLC stream could starve a constrained inbound beat.
        wire ing_fixed = valid[C_ING] && fixed[C_ING] && !drop[C_ING];
        wire mem_fixed = valid[C_MEM] && fixed[C_MEM] && !drop[C_MEM];

        always @* begin
          pref = {cand_pref[SHARED], cand_pref[C_ING], cand_pref[C_LLD]};
          if (shared_aged) begin
            if (mem_fixed) pref[C_LLD] = !half[C_MEM];
            else if (ing_fixed) pref[C_LLD] = !half[C_ING];
            if (ing_fixed) pref[C_MEM] = !half[C_ING];
          end else begin
            if (ing_fixed) pref[C_LLD] = !half[C_ING];
            else if (mem_fixed) pref[C_LLD] = !half[C_MEM];
            if (mem_fixed) pref[C_ING] = !half[C_MEM];
          end
        end

        // Placement order, highest priority first
        reg [1:0] order[0:SLOT_N-1];

        always @* begin
          order[0] = C_LLD;
          order[1] = shared_aged ? C_MEM : C_ING;
          order[2] = shared_aged ? C_ING : C_MEM;
        end

        reg [SLOT_N-1:0] place;
        reg [SLOT_N-1:0] place_drop;
        reg [SLOT_N-1:0] place_half;
        reg [1:0] half_used;
        reg clash;
        integer k;
        integer j;
        reg [1:0] c;
        reg [1:0] d;

        always @* begin
          place      = {SLOT_N{1'b0}};
          place_drop = {SLOT_N{1'b0}};
          place_half = {SLOT_N{1'b0}};
          half_used  = 2'b00;
          for (k = 0; k < SLOT_N; k = k + 1) begin
            c = order[k];

            // Two writes of one kind to one beat in a cycle would lose one of them
            clash = 1'b0;
            for (j = 0; j < k; j = j + 1) begin
              d = order[j];
              if (place[d] && kind[d] != WK_OPND && kind[c] != WK_OPND && addr[d] == addr[c] &&
                  !((kind[d] == WK_WRITER && kind[c] == WK_FILL) ||
                    (kind[d] == WK_FILL && kind[c] == WK_WRITER)))
                clash = 1'b1;
            end

            if (valid[c] && !clash) begin
              if (drop[c]) begin
                place[c]      = 1'b1;
                place_drop[c] = 1'b1;
              end else if (fixed[c]) begin
                if (!half_used[half[c]]) begin
                  place[c]           = 1'b1;
                  place_half[c]      = half[c];
                  half_used[half[c]] = 1'b1;
                end
              end else if (!half_used[pref[c]]) begin
                place[c]           = 1'b1;
                place_half[c]      = pref[c];
                half_used[pref[c]] = 1'b1;
              end else if (!half_used[!pref[c]]) begin
                place[c]            = 1'b1;
                place_half[c]       = !pref[c];
                half_used[!pref[c]] = 1'b1;
              end
            end
          end
        end

        assign trial_place[4*gw+gn] = place;
        assign trial_drop[4*gw+gn] = place_drop;
        assign trial_half[4*gw+gn] = place_half;

        // Write port selects, half 1 above half 0
        assign trial_land[4*gw+gn] = {
          place & ~place_drop & place_half, place & ~place_drop & ~place_half
        };
      end
    end
  endgenerate

  // Placed writes. alu_first settles well before the inbound head's need, so it picks the way
  // first and the need picks the trial last. The queue head and the ALU write each take the
  // shared slot of their own way.
  reg [SLOT_N-1:0] way_place[0:3];
  reg [SLOT_N-1:0] way_drop[0:3];
  reg [SLOT_N-1:0] way_half[0:3];
  reg [2*SLOT_N-1:0] way_land[0:3];
  integer w;

  always @* begin
    for (w = 0; w < 4; w = w + 1) begin
      way_place[w] = alu_first ? trial_place[4+w] : trial_place[w];
      way_drop[w]  = alu_first ? trial_drop[4+w] : trial_drop[w];
      way_half[w]  = alu_first ? trial_half[4+w] : trial_half[w];
      way_land[w]  = alu_first ? trial_land[4+w] : trial_land[w];
    end
  end

  wire [SLOT_N-1:0] place = way_place[cand_need[C_ING]];
  wire [SLOT_N-1:0] place_drop = way_drop[cand_need[C_ING]];
  wire [SLOT_N-1:0] place_half = way_half[cand_need[C_ING]];

  wire [CAND_N-1:0] cand_place = {
    alu_first && place[C_MEM], !alu_first && place[C_MEM], place[1:0]
  };
  wire [CAND_N-1:0] cand_drop = {place_drop[C_MEM], place_drop};
  wire [CAND_N-1:0] cand_half = {place_half[C_MEM], place_half};

  assign iq_pop            = place[C_ING];
  assign mq_pop            = cand_place[C_MEM];
  assign dbuf_amo_wr_ready = cand_place[C_ALU];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alu_turn <= 1'b0;
    else if (dbuf_amo_wr_ready) alu_turn <= 1'b0;
    else if (mq_pop && amo_dbuf_wr_valid) alu_turn <= 1'b1;
  end

  // Shared slot age and the LLC hold
  wire shared_refused = cand_valid[C_MEM] && !place[C_MEM];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_age    <= {AGE_W{1'b0}};
      shared_aged   <= 1'b0;
      dbuf_lld_hold <= 1'b0;
    end else if (!shared_refused) begin
      shared_age    <= {AGE_W{1'b0}};
      shared_aged   <= 1'b0;
      dbuf_lld_hold <= 1'b0;
    end else begin
      if (!shared_aged) shared_age <= shared_age + 1'b1;
      shared_aged   <= shared_aged || (shared_age == SHARED_AGE - 1);
      dbuf_lld_hold <= shared_aged;
    end
  end

  // Landing beats of the placed writes
  wire [BEAT_N-1:0] cand_dec[0:CAND_N-1];

  genvar gd;
  generate
    for (gd = 0; gd < CAND_N; gd = gd + 1) begin : g_cand_dec
      assign cand_dec[gd] = (cand_place[gd] && cand_live[gd] && cand_kind[gd] != WK_OPND) ? beat_dec(
          cand_addr[gd]
      ) : {BEAT_N{1'b0}};
    end
  endgenerate

  // Beat state update; a clear goes first so that a write of the new transaction wins
  integer e;
  integer m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_wr        <= {BEAT_N{1'b0}};
      bs_wr_half   <= {BEAT_N{1'b0}};
      bs_wr_full   <= {BEAT_N{1'b0}};
      bs_fill      <= {BEAT_N{1'b0}};
      bs_fill_half <= {BEAT_N{1'b0}};
      bs_wr_psn    <= {BEAT_N{1'b0}};
      bs_fill_psn  <= {BEAT_N{1'b0}};
    end else begin
      for (e = 0; e < BEAT_N; e = e + 1) begin
        if (clr_dec[e>>1]) begin
          bs_wr[e]      <= 1'b0;
          bs_wr_full[e] <= 1'b0;
          bs_fill[e]    <= 1'b0;
        end
        for (m = 0; m < CAND_N; m = m + 1) begin
          if (cand_dec[m][e]) begin
            case (cand_kind[m])
              WK_WRITER: begin
                bs_wr[e]      <= 1'b1;
                bs_wr_psn[e]  <= 1'b0;
                bs_wr_half[e] <= cand_half[m];
                bs_wr_full[e] <= &cand_strb[m];
              end
              WK_FILL: begin
                bs_fill[e]     <= 1'b1;
                bs_fill_psn[e] <= 1'b0;
                if (!cand_drop[m]) bs_fill_half[e] <= cand_half[m];
              end
              default: begin
                bs_wr[e]        <= 1'b0;
                bs_wr_full[e]   <= 1'b0;
                bs_fill[e]      <= 1'b1;
                bs_fill_half[e] <= cand_half[m];
                bs_fill_psn[e]  <= 1'b0;
              end
            endcase
          end
        end
        if (close_wr_beat[e]) begin
          bs_wr[e]      <= 1'b1;
          bs_wr_full[e] <= 1'b1;
          bs_wr_psn[e]  <= 1'b1;
        end
        if (close_fill_beat[e] || close_mem_beat[e]) begin
          bs_fill[e]     <= 1'b1;
          bs_fill_psn[e] <= 1'b1;
        end
        // The LLC reads the buffer no earlier than the cycle after this command
        if (dir_p4_poison_valid && (e < 2 * VH_TRK_N) && (dir_p4_poison_trk == e[6:1])) begin
          bs_wr[e]       <= 1'b0;
          bs_wr_full[e]  <= 1'b0;
          bs_fill[e]     <= 1'b1;
          bs_fill_psn[e] <= 1'b1;
        end
      end
    end
  end

  // Every slot is encoded while placement runs, so the code is off the select path. The queue
  // head and the ALU write never land in the same cycle, so they share the last slot's encoder.
  wire [1:0] shared = alu_first ? C_ALU : C_MEM;
  wire [BA_W-1:0] slot_addr[0:SLOT_N-1];
  wire [VH_BBEAT_CW-1:0] slot_code[0:SLOT_N-1];

  genvar gk;
  genvar gc;
  generate
    for (gk = 0; gk < SLOT_N; gk = gk + 1) begin : g_slot
      wire [1:0] cand = (gk == C_MEM) ? shared : gk;

      assign slot_addr[gk] = cand_addr[cand];

      for (gc = 0; gc < VH_CHUNK_N; gc = gc + 1) begin : g_enc
        wire [CWORD_W-1:0] word = {
          cand_strb[cand][gc*BYTE_N+:BYTE_N],
          cand_poison[cand][gc],
          cand_data[cand][gc*VH_CHUNK_W+:VH_CHUNK_W]
        };
        wire [VH_ECC_W-1:0] check;
        vh_secded_enc #(
            .DW(CWORD_W),
            .CW(VH_ECC_W)
        ) u_enc (
            .enc_data_i (word),
            .enc_check_o(check)
        );
        assign slot_code[gk][gc*CCODE_W+:CCODE_W] = {check, word};
      end
    end
  endgenerate

  // Write ports, one per half. Placement lands at most one write on a half, so the port is an
  // AND-OR of the slots.
  wire [2*SLOT_N-1:0] land = way_land[cand_need[C_ING]];
  integer h;
  integer n;

  always @* begin
    for (h = 0; h < 2; h = h + 1) begin
      wr_en[h] = |land[h*SLOT_N+:SLOT_N];
      wr_addr[h*BA_W+:BA_W] = {BA_W{1'b0}};
      wr_code[h*VH_BBEAT_CW+:VH_BBEAT_CW] = {VH_BBEAT_CW{1'b0}};
      for (n = 0; n < SLOT_N; n = n + 1) begin
        wr_addr[h*BA_W+:BA_W] = wr_addr[h*BA_W+:BA_W] | ({BA_W{land[h*SLOT_N+n]}} & slot_addr[n]);
        wr_code[h*VH_BBEAT_CW+:VH_BBEAT_CW] = wr_code[h*VH_BBEAT_CW+:VH_BBEAT_CW] |
            ({VH_BBEAT_CW{land[h*SLOT_N+n]}} & slot_code[n]);
      end
    end
  end

endmodule
