// Line buffer checks
`default_nettype none
module vh_dbuf_chk (
    input wire         clk,
    input wire         rst_n,
    input wire [  2:0] place,
    input wire [  2:0] place_drop,
    input wire [  2:0] place_half,
    input wire         lr_valid,
    input wire         in_accept,
    input wire         iq_in_ready,
    input wire [  6:0] in_buf,
    input wire         in_is_snp,
    input wire [  6:0] in_src,
    input wire [  1:0] in_gen,
    input wire         trk_dbuf_arm_valid,
    input wire [  5:0] trk_dbuf_arm_trk,
    input wire [  1:0] trk_dbuf_arm_kind,
    input wire [  6:0] trk_dbuf_arm_node,
    input wire [  1:0] trk_dbuf_arm_gen,
    input wire         trk_dbuf_clr_valid,
    input wire [  5:0] trk_dbuf_clr_trk,
    input wire         sf_dbuf_arm_valid,
    input wire [  2:0] sf_dbuf_arm_bi,
    input wire [  6:0] sf_dbuf_arm_node,
    input wire [  1:0] sf_dbuf_arm_gen,
    input wire         dbuf_trk_done_valid,
    input wire [  5:0] dbuf_trk_done_trk,
    input wire         dbuf_sf_done_valid,
    input wire [  2:0] dbuf_sf_done_bi,
    input wire         lld_dbuf_rd_valid,
    input wire         dbuf_lld_rd_ready,
    input wire         dbuf_lld_rd_rvalid,
    input wire         mem_dbuf_rd_valid,
    input wire         dbuf_mem_rd_ready,
    input wire         dbuf_mem_rd_rvalid,
    input wire         cmp_dbuf_rd_valid,
    input wire         dbuf_cmp_rd_ready,
    input wire         dbuf_cmp_rd_rvalid,
    input wire         amo_dbuf_rd_valid,
    input wire         dbuf_amo_rd_ready,
    input wire         dbuf_amo_rd_rvalid,
    input wire         amo_dbuf_wr_valid,
    input wire         dbuf_amo_wr_ready,
    input wire         dbuf_lld_hold,
    input wire [  1:0] mq_level,
    input wire         trk_dbuf_close_valid,
    input wire [  5:0] trk_dbuf_close_trk,
    input wire         sf_dbuf_close_valid,
    input wire [  2:0] sf_dbuf_close_bi,
    input wire [143:0] bs_wr,
    input wire [143:0] bs_wr_full,
    input wire [  3:0] late_cnt,
    input wire         rd_any,
    input wire [  3:0] rd_gnt,
    input wire [  3:0] rd_mask,
    input wire [  3:0] arb_mask,
    input wire [  7:0] rd_addr,
    input wire [  7:0] ram_raddr0,
    input wire [  7:0] ram_raddr1,
    input wire [  7:0] lld_rd_addr,
    input wire [  7:0] mem_rd_addr,
    input wire [  7:0] cmp_rd_addr,
    input wire [  7:0] amo_rd_addr,
    input wire         mq_valid,
    input wire [  7:0] mq_head_addr,
    input wire [  7:0] mq_tail_addr,
    input wire         mq_pop,
    input wire         dbuf_ev_valid,
    input wire [  3:0] evq_level,
    input wire [  3:0] ev_total,
    input wire         ing_rsp_valid,
    input wire [ 45:0] ing_rsp_flit,
    input wire         owe_wr_valid,
    input wire [  1:0] owe_wr_miss,
    input wire         owe_snp_valid,
    input wire [  1:0] owe_snp_miss,
    input wire [  5:0] owe_trk,
    input wire         owe_bi_valid,
    input wire [  1:0] owe_bi_miss,
    input wire [  2:0] owe_bi,
    input wire         in_valid,
    input wire         in_idx_ok,
    input wire         in_is_wr,
    input wire         in_beat,
    input wire         dir_p4_poison_valid,
    input wire [  5:0] dir_p4_poison_trk,
    input wire [143:0] bs_fill,
    input wire [143:0] bs_fill_psn
);

  // One write per half and cycle
  wire [2:0] on_half0 = place & ~place_drop & ~place_half;
  wire [2:0] on_half1 = place & ~place_drop & place_half;

  a_half0_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(on_half0));

  a_half1_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(on_half1));

  // Booked LLC returns and inbound DAT are never refused
  a_lld_rtn_written :
  assert property (@(posedge clk) disable iff (!rst_n) lr_valid |-> place[0]);

  a_ing_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |-> iq_in_ready);

  a_mem_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) mq_level <= 2);

  // Armed beat counts per arm, kept apart from the design's own state
  reg [1:0] exp_wr[0:71];
  reg [1:0] got_wr[0:71];
  reg [1:0] exp_snp[0:71];
  reg [1:0] got_snp[0:71];
  wire [6:0] arm_buf = {1'b0, trk_dbuf_arm_trk};
  wire [6:0] clr_buf = {1'b0, trk_dbuf_clr_trk};
  wire [6:0] bi_buf = 7'd64 + {4'd0, sf_dbuf_arm_bi};
  wire [6:0] close_buf = {1'b0, trk_dbuf_close_trk};
  wire [6:0] bi_close_buf = 7'd64 + {4'd0, sf_dbuf_close_bi};
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < 72; b = b + 1) begin
        exp_wr[b]  <= 2'd0;
        got_wr[b]  <= 2'd0;
        exp_snp[b] <= 2'd0;
        got_snp[b] <= 2'd0;
      end
    end else begin
      if (in_accept && !in_is_snp) got_wr[in_buf] <= got_wr[in_buf] + 2'd1;
      if (in_accept && in_is_snp) got_snp[in_buf] <= got_snp[in_buf] + 2'd1;
      // A closed arm counts as complete and takes no more beats
      if (trk_dbuf_close_valid) begin
        got_wr[close_buf]  <= exp_wr[close_buf];
        got_snp[close_buf] <= exp_snp[close_buf];
      end
      if (sf_dbuf_close_valid) got_snp[bi_close_buf] <= exp_snp[bi_close_buf];
      if (trk_dbuf_clr_valid) begin
        exp_wr[clr_buf]  <= 2'd0;
        exp_snp[clr_buf] <= 2'd0;
      end
      if (trk_dbuf_arm_valid) begin
        case (trk_dbuf_arm_kind)
          2'd0: begin
            exp_wr[arm_buf]  <= 2'd0;
            exp_snp[arm_buf] <= 2'd0;
          end
          2'd3: begin
            exp_snp[arm_buf] <= 2'd2;
            got_snp[arm_buf] <= 2'd0;
          end
          default: begin
            exp_wr[arm_buf] <= (trk_dbuf_arm_kind == 2'd2) ? 2'd1 : 2'd2;
            got_wr[arm_buf] <= 2'd0;
          end
        endcase
      end
      if (sf_dbuf_arm_valid) begin
        exp_wr[bi_buf]  <= 2'd0;
        exp_snp[bi_buf] <= 2'd2;
        got_snp[bi_buf] <= 2'd0;
      end
    end
  end

  // Expected senders per arm; an arm open to any core keeps the sender of its first beat
  localparam [6:0] NODE_ANY = 7'h7e;
  reg [6:0] node_wr [0:71];
  reg [6:0] node_snp[0:71];

  always @(posedge clk) begin
    if (in_accept && in_is_snp) node_snp[in_buf] <= in_src;
    if (trk_dbuf_arm_valid && trk_dbuf_arm_kind == 2'd3) node_snp[arm_buf] <= trk_dbuf_arm_node;
    else if (trk_dbuf_arm_valid) node_wr[arm_buf] <= trk_dbuf_arm_node;
    if (sf_dbuf_arm_valid) node_snp[bi_buf] <= sf_dbuf_arm_node;
  end

  a_beat_from_expected_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept |-> (in_is_snp ? (node_snp[in_buf] == in_src || node_snp[in_buf] == NODE_ANY) :
                     node_wr[in_buf] == in_src));

  // Generation of each arm, as the arm ports gave it
  reg [1:0] gen_wr [0:71];
  reg [1:0] gen_snp[0:71];

  always @(posedge clk) begin
    if (trk_dbuf_arm_valid && trk_dbuf_arm_kind == 2'd3) gen_snp[arm_buf] <= trk_dbuf_arm_gen;
    else if (trk_dbuf_arm_valid) gen_wr[arm_buf] <= trk_dbuf_arm_gen;
    if (sf_dbuf_arm_valid) gen_snp[bi_buf] <= sf_dbuf_arm_gen;
  end

  // A late beat of an older use never lands in the buffer of a reused tracker or entry
  a_beat_of_arm_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept |-> in_gen == (in_is_snp ? gen_snp[in_buf] : gen_wr[in_buf]));

  a_beats_within_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept |-> (in_is_snp ? got_snp[in_buf] < exp_snp[in_buf] : got_wr[in_buf] < exp_wr[in_buf]));

  a_trk_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_trk_done_valid |->
      (exp_wr[{1'b0, dbuf_trk_done_trk}] != 2'd0 &&
       got_wr[{1'b0, dbuf_trk_done_trk}] == exp_wr[{1'b0, dbuf_trk_done_trk}]) ||
      (exp_snp[{1'b0, dbuf_trk_done_trk}] != 2'd0 &&
       got_snp[{1'b0, dbuf_trk_done_trk}] == exp_snp[{1'b0, dbuf_trk_done_trk}]));

  a_sf_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_sf_done_valid |-> got_snp[7'd64+{4'd0, dbuf_sf_done_bi}] == 2'd2);

  // A full writer beat implies a writer beat
  a_full_needs_wr :
  assert property (@(posedge clk) disable iff (!rst_n) (bs_wr_full & ~bs_wr) == 144'd0);

  // Shared read port, fixed two-cycle latency
  a_read_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {dbuf_lld_rd_ready, dbuf_mem_rd_ready, dbuf_cmp_rd_ready, dbuf_amo_rd_ready}
  ));

  a_lld_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lld_dbuf_rd_valid && dbuf_lld_rd_ready |-> ##2 dbuf_lld_rd_rvalid);

  a_mem_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dbuf_rd_valid && dbuf_mem_rd_ready |-> ##2 dbuf_mem_rd_rvalid);

  a_cmp_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_dbuf_rd_valid && dbuf_cmp_rd_ready |-> ##2 dbuf_cmp_rd_rvalid);

  a_amo_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_rd_valid && dbuf_amo_rd_ready |-> ##2 dbuf_amo_rd_rvalid);

  a_lld_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_lld_rd_ready |-> lld_dbuf_rd_valid);

  a_mem_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_mem_rd_ready |-> mem_dbuf_rd_valid);

  // A read never overtakes a memory beat of its beat still in the queue
  a_read_behind_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_any |-> !(mq_valid && mq_head_addr == rd_addr) &&
      !(mq_level == 2'd2 && mq_tail_addr == rd_addr));

  // The read address copies follow the arbiter's grant, and the LLC address with no grant
  wire [7:0] granted_addr = rd_gnt[1] ? mem_rd_addr : rd_gnt[2] ? cmp_rd_addr :
      rd_gnt[3] ? amo_rd_addr : lld_rd_addr;

  a_read_addr_granted :
  assert property (@(posedge clk) disable iff (!rst_n) rd_addr == granted_addr);

  a_read_addr_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_raddr0 == rd_addr && ram_raddr1 == rd_addr);

  a_read_mask_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rd_mask == arb_mask);

  // Stale drops waiting to be counted never pass the inbound queue depth
  a_late_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) late_cnt <= 4'd8);

  a_alu_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_amo_wr_ready |-> amo_dbuf_wr_valid);

  // An ALU write is passed over by at most one memory return
  a_alu_waits_one_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_wr_valid && mq_pop |=> !(amo_dbuf_wr_valid && mq_pop));

  // Memory returns and ALU writes share one write slot. It is refused at most 11 cycles in a
  // row, and the two take it in turn, so the head of the memory queue and an ALU write are
  // each refused at most 23 cycles before they land.
  localparam SHARED_REFUSED_MAX = 11;
  localparam WRITER_REFUSED_MAX = 23;

  wire shared_valid = mq_valid || amo_dbuf_wr_valid;
  wire shared_placed = mq_pop || dbuf_amo_wr_ready;
  reg [4:0] shared_refused;
  reg [4:0] mem_refused;
  reg [4:0] alu_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_refused <= 5'd0;
      mem_refused <= 5'd0;
      alu_refused <= 5'd0;
    end else begin
      shared_refused <= (shared_valid && !shared_placed && shared_refused != 5'd31) ?
          shared_refused + 5'd1 : (shared_valid && !shared_placed) ? shared_refused : 5'd0;
      mem_refused <= (mq_valid && !mq_pop && mem_refused != 5'd31) ? mem_refused + 5'd1 :
          (mq_valid && !mq_pop) ? mem_refused : 5'd0;
      alu_refused <= (amo_dbuf_wr_valid && !dbuf_amo_wr_ready && alu_refused != 5'd31) ?
          alu_refused + 5'd1 : (amo_dbuf_wr_valid && !dbuf_amo_wr_ready) ? alu_refused : 5'd0;
    end
  end

  a_shared_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shared_refused <= SHARED_REFUSED_MAX);

  a_mem_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mem_refused <= WRITER_REFUSED_MAX);

  a_alu_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n) alu_refused <= WRITER_REFUSED_MAX);

  // LLC reads into the buffers are held only for a waiting memory return or ALU write
  a_lld_hold_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_lld_hold |-> shared_valid);

  c_lld_hold :
  cover property (@(posedge clk) disable iff (!rst_n) dbuf_lld_hold);

  c_shared_aged :
  cover property (@(posedge clk) disable iff (!rst_n) shared_refused == 5'd4 && shared_placed);

  a_alu_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_wr_valid && !dbuf_amo_wr_ready |=> amo_dbuf_wr_valid);

  // A SnpResp with dhome clear from the sender of an open SnpData arm, in its generation.
  // The sender owes no data when that arm is closed later, or in the same cycle.
  wire rsp_snp = ing_rsp_valid && ing_rsp_flit[3:0] == 4'h1 && !ing_rsp_flit[41];
  wire [8:0] rsp_htid = ing_rsp_flit[34:26];
  wire [6:0] rsp_buf = rsp_htid[8] ? 7'd64 + {4'd0, rsp_htid[2:0]} : {1'b0, rsp_htid[5:0]};
  wire rsp_quiet = rsp_snp && (!rsp_htid[8] || rsp_htid[5:3] == 3'd0) &&
      exp_snp[rsp_buf] != 2'd0 && got_snp[rsp_buf] != exp_snp[rsp_buf] &&
      gen_snp[rsp_buf] == rsp_htid[7:6] && node_snp[rsp_buf] == ing_rsp_flit[10:4];
  reg quiet[0:71];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < 72; b = b + 1) quiet[b] <= 1'b0;
    end else begin
      if (rsp_quiet) quiet[rsp_buf] <= 1'b1;
      if (trk_dbuf_arm_valid && trk_dbuf_arm_kind == 2'd3) quiet[arm_buf] <= 1'b0;
      if (sf_dbuf_arm_valid) quiet[bi_buf] <= 1'b0;
    end
  end

  a_quiet_sender_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      owe_snp_valid |-> !quiet[{1'b0, owe_trk}] && !(rsp_quiet && rsp_buf == {1'b0, owe_trk}));

  a_quiet_core_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      owe_bi_valid |-> !quiet[7'd64+{4'd0, owe_bi}] &&
      !(rsp_quiet && rsp_buf == 7'd64 + {4'd0, owe_bi}));

  // Beats of each arm's sender in the arm's generation, taken or not. A debt left by a close
  // covers exactly the expected beats that have not come by the end of the close cycle, so a
  // beat refused after the tracker timeout, or in the close cycle, is never owed again.
  reg [1:0] paid_wr[0:71];
  reg [1:0] paid_snp[0:71];
  wire [1:0] in_bit = in_beat ? 2'b10 : 2'b01;
  wire in_pays_wr = in_valid && in_idx_ok && in_is_wr && exp_wr[in_buf] != 2'd0 &&
      gen_wr[in_buf] == in_gen && node_wr[in_buf] == in_src;
  wire in_pays_snp = in_valid && in_idx_ok && in_is_snp && exp_snp[in_buf] != 2'd0 &&
      gen_snp[in_buf] == in_gen && (node_snp[in_buf] == in_src || node_snp[in_buf] == NODE_ANY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < 72; b = b + 1) begin
        paid_wr[b]  <= 2'b00;
        paid_snp[b] <= 2'b00;
      end
    end else begin
      if (in_pays_wr) paid_wr[in_buf] <= paid_wr[in_buf] | in_bit;
      if (in_pays_snp) paid_snp[in_buf] <= paid_snp[in_buf] | in_bit;
      if (trk_dbuf_clr_valid) begin
        paid_wr[clr_buf]  <= 2'b00;
        paid_snp[clr_buf] <= 2'b00;
      end
      if (trk_dbuf_arm_valid && trk_dbuf_arm_kind != 2'd3) paid_wr[arm_buf] <= 2'b00;
      if (trk_dbuf_arm_valid && trk_dbuf_arm_kind != 2'd1 && trk_dbuf_arm_kind != 2'd2)
        paid_snp[arm_buf] <= 2'b00;
      if (sf_dbuf_arm_valid) paid_snp[bi_buf] <= 2'b00;
    end
  end

  function automatic logic [1:0] beats_of(input logic [1:0] count);
    return (count == 2'd1) ? 2'b01 : (count == 2'd2) ? 2'b11 : 2'b00;
  endfunction

  wire [1:0] wr_unpaid = beats_of(
      exp_wr[close_buf]
  ) & ~paid_wr[close_buf] & ~((in_pays_wr && in_buf == close_buf) ? in_bit : 2'b00);
  wire [1:0] snp_unpaid = beats_of(
      exp_snp[close_buf]
  ) & ~paid_snp[close_buf] & ~((in_pays_snp && in_buf == close_buf) ? in_bit : 2'b00);
  wire [1:0] bi_unpaid = beats_of(
      exp_snp[bi_close_buf]
  ) & ~paid_snp[bi_close_buf] & ~((in_pays_snp && in_buf == bi_close_buf) ? in_bit : 2'b00);
  wire wr_close_open = trk_dbuf_close_valid && got_wr[close_buf] != exp_wr[close_buf] &&
      !(trk_dbuf_clr_valid && clr_buf == close_buf) &&
      !(trk_dbuf_arm_valid && arm_buf == close_buf && trk_dbuf_arm_kind != 2'd3);
  wire snp_close_open = trk_dbuf_close_valid && got_snp[close_buf] != exp_snp[close_buf] &&
      !(trk_dbuf_clr_valid && clr_buf == close_buf) && !(trk_dbuf_arm_valid &&
      arm_buf == close_buf && trk_dbuf_arm_kind != 2'd1 && trk_dbuf_arm_kind != 2'd2) &&
      !quiet[close_buf] && !(rsp_quiet && rsp_buf == close_buf);

  a_wr_debt_unpaid :
  assert property (@(posedge clk) disable iff (!rst_n) owe_wr_valid |-> owe_wr_miss == wr_unpaid);

  a_wr_debt_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_close_open && wr_unpaid != 2'b00 |-> owe_wr_valid);

  a_snp_debt_unpaid :
  assert property (@(posedge clk) disable iff (!rst_n)
      owe_snp_valid |-> owe_snp_miss == snp_unpaid);

  a_snp_debt_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_close_open && snp_unpaid != 2'b00 |-> owe_snp_valid);

  a_bi_debt_unpaid :
  assert property (@(posedge clk) disable iff (!rst_n) owe_bi_valid |-> owe_bi_miss == bi_unpaid);

  // A buffer that a fenced pass writes to the LLC poisoned reads as missing fill only
  reg poisoned;
  reg [5:0] poisoned_trk;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) poisoned <= 1'b0;
    else poisoned <= dir_p4_poison_valid;
  end
  always @(posedge clk) poisoned_trk <= dir_p4_poison_trk;
  wire [7:0] poisoned_beat = {1'b0, poisoned_trk, 1'b0};

  a_poisoned_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      poisoned |-> bs_fill[poisoned_beat+:2] == 2'b11 && bs_fill_psn[poisoned_beat+:2] == 2'b11 &&
      bs_wr[poisoned_beat+:2] == 2'b00);

  // Events waiting for the log stay within the queue, and every cycle with an event waiting
  // or new offers one
  a_event_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) evq_level <= 4'd8);

  a_event_offered :
  assert property (@(posedge clk) disable iff (!rst_n) ev_total != 4'd0 |=> dbuf_ev_valid);

endmodule

bind vh_dbuf vh_dbuf_chk u_vh_dbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .place(u_place.place),
    .place_drop(u_place.place_drop),
    .place_half(u_place.place_half),
    .lr_valid(u_place.lr_valid),
    .in_accept(u_arm.in_accept),
    .iq_in_ready(u_arm.iq_in_ready),
    .in_buf(u_arm.in_buf),
    .in_is_snp(u_arm.in_is_snp),
    .in_src(u_arm.in_src),
    .in_gen(u_arm.in_gen),
    .trk_dbuf_arm_valid(trk_dbuf_arm_valid),
    .trk_dbuf_arm_trk(trk_dbuf_arm_trk),
    .trk_dbuf_arm_kind(trk_dbuf_arm_kind),
    .trk_dbuf_arm_node(trk_dbuf_arm_node),
    .trk_dbuf_arm_gen(trk_dbuf_arm_gen),
    .trk_dbuf_clr_valid(trk_dbuf_clr_valid),
    .trk_dbuf_clr_trk(trk_dbuf_clr_trk),
    .sf_dbuf_arm_valid(sf_dbuf_arm_valid),
    .sf_dbuf_arm_bi(sf_dbuf_arm_bi),
    .sf_dbuf_arm_node(sf_dbuf_arm_node),
    .sf_dbuf_arm_gen(sf_dbuf_arm_gen),
    .dbuf_trk_done_valid(dbuf_trk_done_valid),
    .dbuf_trk_done_trk(dbuf_trk_done_trk),
    .dbuf_sf_done_valid(dbuf_sf_done_valid),
    .dbuf_sf_done_bi(dbuf_sf_done_bi),
    .lld_dbuf_rd_valid(lld_dbuf_rd_valid),
    .dbuf_lld_rd_ready(dbuf_lld_rd_ready),
    .dbuf_lld_rd_rvalid(dbuf_lld_rd_rvalid),
    .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
    .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
    .dbuf_mem_rd_rvalid(dbuf_mem_rd_rvalid),
    .cmp_dbuf_rd_valid(cmp_dbuf_rd_valid),
    .dbuf_cmp_rd_ready(dbuf_cmp_rd_ready),
    .dbuf_cmp_rd_rvalid(dbuf_cmp_rd_rvalid),
    .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
    .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
    .dbuf_amo_rd_rvalid(dbuf_amo_rd_rvalid),
    .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
    .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
    .dbuf_lld_hold(dbuf_lld_hold),
    .mq_level(mq_level),
    .trk_dbuf_close_valid(trk_dbuf_close_valid),
    .trk_dbuf_close_trk(trk_dbuf_close_trk),
    .sf_dbuf_close_valid(sf_dbuf_close_valid),
    .sf_dbuf_close_bi(sf_dbuf_close_bi),
    .bs_wr(bs_wr),
    .bs_wr_full(bs_wr_full),
    .late_cnt(u_arm.late_cnt),
    .rd_any(u_read.rd_any),
    .rd_gnt(u_read.rd_gnt),
    .rd_mask(u_read.rd_mask),
    .arb_mask(u_read.u_rd_arb.arb_mask),
    .rd_addr(u_read.rd_addr),
    .ram_raddr0(u_read.ram_raddr[0]),
    .ram_raddr1(u_read.ram_raddr[1]),
    .lld_rd_addr(u_read.lld_rd_addr),
    .mem_rd_addr(u_read.mem_rd_addr),
    .cmp_rd_addr(u_read.cmp_rd_addr),
    .amo_rd_addr(u_read.amo_rd_addr),
    .mq_valid(mq_valid),
    .mq_head_addr(mq_head_addr),
    .mq_tail_addr(mq_tail_addr),
    .mq_pop(u_place.mq_pop),
    .dbuf_ev_valid(dbuf_ev_valid),
    .evq_level(evq_level),
    .ev_total(ev_total),
    .ing_rsp_valid(ing_rsp_valid),
    .ing_rsp_flit(ing_rsp_flit),
    .owe_wr_valid(owe_wr_valid),
    .owe_wr_miss(owe_wr_miss),
    .owe_snp_valid(owe_snp_valid),
    .owe_snp_miss(owe_snp_miss),
    .owe_trk(owe_trk),
    .owe_bi_valid(owe_bi_valid),
    .owe_bi_miss(owe_bi_miss),
    .owe_bi(owe_bi),
    .in_valid(ing_dat_valid),
    .in_idx_ok(u_arm.in_idx_ok),
    .in_is_wr(u_arm.in_is_wr),
    .in_beat(u_arm.in_beat),
    .dir_p4_poison_valid(dir_p4_poison_valid),
    .dir_p4_poison_trk(dir_p4_poison_trk),
    .bs_fill(bs_fill),
    .bs_fill_psn(bs_fill_psn)
);

`default_nettype wire
