// Tracker timeouts.
// A prescaler makes the timeout tick. Each entry counts ticks while an outside agent owes it
// an answer, restarting from every answer, and asks for a timeout once the count reaches the
// limit. An answer that arrives before the timeout is sent drops the request again. Because
// the line buffer and the snoop engine report an answer a few cycles after its flit is at the
// port, a flit for the entry holds the request for those cycles so that its report can still
// cancel it.
`include "vh_widths.vh"

module vh_trk_timer (
    input wire clk,
    input wire rst_n,

    input wire [`VH_TICK_DIV_W-1:0] cfg_tick_div,
    input wire [ `VH_TIMEOUT_W-1:0] cfg_timeout,

    input wire alloc_valid,
    input wire [`VH_TRK_W-1:0] alloc_idx,
    input wire [`VH_TRK_N-1:0] ent_live,
    input wire [`VH_TRK_N-1:0] ent_outside,

    // answers
    input wire snp_trk_done_valid,
    input wire [`VH_TRK_W-1:0] snp_trk_done_trk,
    input wire dbuf_trk_done_valid,
    input wire [`VH_TRK_W-1:0] dbuf_trk_done_trk,
    input wire mem_trk_rd_done_valid,
    input wire [`VH_TRK_W-1:0] mem_trk_rd_done_trk,
    input wire mem_trk_rd_taken_valid,
    input wire [`VH_TRK_W-1:0] mem_trk_rd_taken_trk,
    input wire mem_trk_wr_done_valid,
    input wire [`VH_TRK_W-1:0] mem_trk_wr_done_trk,
    input wire cmp_trk_sent_valid,
    input wire [`VH_TRK_W-1:0] cmp_trk_sent_trk,
    input wire [`VH_TRK_N-1:0] ack_hit,
    // SnpResp or data flit for the entry, a cycle after it was at the port
    input wire [`VH_TRK_N-1:0] ent_hint,

    // timeout sent
    input wire timeout_valid,
    input wire [`VH_TRK_W-1:0] timeout_pick,

    output reg trk_tick,
    output wire [`VH_TRK_N-1:0] ent_answered,
    output reg [`VH_TRK_N-1:0] ent_timeout_pending,
    output reg trk_dbuf_tmo_valid,
    output reg [`VH_TRK_W-1:0] trk_dbuf_tmo_trk
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = VH_TRK_N;

  // Tick prescaler
  reg  [VH_TICK_DIV_W-1:0] tick_count;
  wire                     tick_now = ({1'b0, tick_count} + 17'd1) >= {1'b0, cfg_tick_div};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= 16'd0;
      trk_tick   <= 1'b0;
    end else begin
      tick_count <= tick_now ? 16'd0 : tick_count + 1'b1;
      trk_tick   <= tick_now;
    end
  end

  // Any answer for an entry restarts its timeout count
  reg [N-1:0] answer_now;
  always @* begin
    answer_now = {N{1'b0}};
    if (snp_trk_done_valid) answer_now[snp_trk_done_trk] = 1'b1;
    if (dbuf_trk_done_valid) answer_now[dbuf_trk_done_trk] = 1'b1;
    if (mem_trk_rd_done_valid) answer_now[mem_trk_rd_done_trk] = 1'b1;
    if (mem_trk_rd_taken_valid) answer_now[mem_trk_rd_taken_trk] = 1'b1;
    if (mem_trk_wr_done_valid) answer_now[mem_trk_wr_done_trk] = 1'b1;
    if (cmp_trk_sent_valid) answer_now[cmp_trk_sent_trk] = 1'b1;
    answer_now = answer_now | ack_hit;
  end

  // Report hold. A flit for the entry holds its timeout request for HOLD_CYCLES, which covers
  // the report delay of the line buffer and the snoop engine. Once the timeout is pending a
  // flit can restart the hold only once, so a stream of strays with the entry's htid delays
  // the timeout by at most two holds.
  localparam [3:0] HOLD_CYCLES = 4'd8;
  reg [3:0] hold[0:N-1];
  reg [N-1:0] hold_spent;
  reg [N-1:0] hold_load;
  reg [N-1:0] held;
  integer h;
  always @* begin
    for (h = 0; h < N; h = h + 1) begin
      hold_load[h] = ent_hint[h] && !(ent_timeout_pending[h] && hold_spent[h]);
      held[h] = hold_load[h] || (hold[h] != 4'd0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_spent <= {N{1'b0}};
      for (h = 0; h < N; h = h + 1) hold[h] <= 4'd0;
    end else begin
      for (h = 0; h < N; h = h + 1) begin
        if (alloc_valid && (alloc_idx == h[5:0])) begin
          hold[h] <= 4'd0;
          hold_spent[h] <= 1'b0;
        end else begin
          if (hold_load[h]) hold[h] <= HOLD_CYCLES;
          else if (hold[h] != 4'd0) hold[h] <= hold[h] - 4'd1;

          if (!ent_timeout_pending[h]) hold_spent[h] <= 1'b0;
          else if (hold_load[h]) hold_spent[h] <= 1'b1;
        end
      end
    end
  end

  // Requests that may not be sent this cycle
  assign ent_answered = answer_now | held | ~ent_outside;

  // Timeout notice for the line buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) trk_dbuf_tmo_valid <= 1'b0;
    else trk_dbuf_tmo_valid <= timeout_valid;
  end

  always @(posedge clk) begin
    if (timeout_valid) trk_dbuf_tmo_trk <= timeout_pick;
  end

  // Per-entry counts
  reg [VH_TIMEOUT_W-1:0] count[0:N-1];
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_timeout_pending <= {N{1'b0}};
      for (e = 0; e < N; e = e + 1) count[e] <= 4'd0;
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (alloc_valid && (alloc_idx == e[5:0])) begin
          count[e] <= 4'd0;
          ent_timeout_pending[e] <= 1'b0;
        end else if (ent_live[e]) begin
          // Count runs only while an outside agent owes an answer, from the last one
          if (!ent_outside[e] || answer_now[e]) count[e] <= 4'd0;
          else if (tick_now && !ent_timeout_pending[e]) begin
            if ({1'b0, count[e]} + 5'd1 >= {1'b0, cfg_timeout}) ent_timeout_pending[e] <= 1'b1;
            else count[e] <= count[e] + 1'b1;
          end

          // An answer shows the agent is alive, so a pending timeout is dropped, and so is one
          // that has nothing outside left to close
          if (answer_now[e] || !ent_outside[e]) ent_timeout_pending[e] <= 1'b0;

          if (timeout_valid && (timeout_pick == e[5:0])) begin
            ent_timeout_pending[e] <= 1'b0;
            count[e] <= 4'd0;
          end
        end
      end
    end
  end

endmodule
