// Completion generator: builds every outbound RSP and DAT flit. RSP sources share one output
// register in round-robin order. DAT beats come from the LLC (booked, through a small egress
// queue that an empty queue bypasses), from memory, from a line buffer or the atomic old
// value, and from error completions; a line is granted whole, so its two beats leave together.
`include "vh_widths.vh"

module vh_cmp (
    input wire clk,
    input wire rst_n,
    input wire [`VH_NODE_W-1:0] strap_node_id,
    input wire ing_err_valid,
    input wire [`VH_REQ_OPC_W-1:0] ing_err_opc,
    input wire [`VH_NODE_W-1:0] ing_err_src,
    input wire [`VH_TXN_W-1:0] ing_err_txnid,
    input wire arb_cmp_rsp_valid,
    input wire [`VH_RSP_OPC_W-1:0] arb_cmp_rsp_opc,
    input wire [`VH_NODE_W-1:0] arb_cmp_rsp_tgt,
    input wire [`VH_TXN_W-1:0] arb_cmp_rsp_txnid,
    input wire [`VH_QOS_W-1:0] arb_cmp_rsp_qos,
    input wire trk_cmp_rsp_valid,
    input wire [`VH_RSP_OPC_W-1:0] trk_cmp_rsp_opc,
    input wire [`VH_NODE_W-1:0] trk_cmp_rsp_tgt,
    input wire [`VH_TXN_W-1:0] trk_cmp_rsp_txnid,
    input wire [`VH_HTID_W-1:0] trk_cmp_rsp_htid,
    input wire [`VH_RESP_W-1:0] trk_cmp_rsp_resp,
    input wire [`VH_ERR_W-1:0] trk_cmp_rsp_err,
    input wire trk_cmp_hdr_valid,
    input wire [`VH_TRK_W-1:0] trk_cmp_hdr_trk,
    input wire [`VH_NODE_W-1:0] trk_cmp_hdr_tgt,
    input wire [`VH_TXN_W-1:0] trk_cmp_hdr_txnid,
    input wire [`VH_HTID_W-1:0] trk_cmp_hdr_htid,
    input wire [`VH_RESP_W-1:0] trk_cmp_hdr_resp,
    input wire [`VH_ERR_W-1:0] trk_cmp_hdr_err,
    input wire trk_cmp_dat_valid,
    input wire [`VH_TRK_W-1:0] trk_cmp_dat_trk,
    input wire trk_cmp_dat_src,
    input wire trk_cmp_dat_poison,
    input wire lld_rtn_valid,
    input wire [`VH_DST_W-1:0] lld_rtn_dst,
    // Returns to egress always name a tracker, so the top index bit is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_BUF_W-1:0] lld_rtn_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire lld_rtn_beat,
    input wire lld_rtn_last,
    input wire [`VH_BEAT_W-1:0] lld_rtn_data,
    input wire [`VH_PSN_W-1:0] lld_rtn_poison,
    input wire lld_cmp_book_valid,
    input wire lld_cmp_unbook_valid,
    input wire mem_rtn_valid,
    input wire [`VH_DST_W-1:0] mem_rtn_dst,
    input wire [`VH_TRK_W-1:0] mem_rtn_trk,
    input wire mem_rtn_beat,
    input wire mem_rtn_last,
    input wire [`VH_BEAT_W-1:0] mem_rtn_data,
    input wire [`VH_PSN_W-1:0] mem_rtn_poison,
    input wire egr_cmp_rsp_ready,
    input wire egr_cmp_dat_ready,
    input wire dbuf_cmp_rd_ready,
    input wire dbuf_cmp_rd_rvalid,
    input wire [`VH_BEAT_W-1:0] dbuf_rd_data,
    input wire [`VH_PSN_W-1:0] dbuf_rd_poison,
    input wire amo_cmp_rd_rvalid,
    input wire [`VH_CHUNK_W-1:0] amo_cmp_rd_data,
    input wire amo_cmp_rd_poison,
    output reg cmp_egr_rsp_valid,
    output reg [`VH_RSP_W-1:0] cmp_egr_rsp_flit,
    output reg cmp_egr_dat_valid,
    output wire [`VH_DAT_W-1:0] cmp_egr_dat_flit,
    output wire cmp_ing_err_ready,
    output wire cmp_arb_rsp_ready,
    output wire cmp_trk_rsp_ready,
    output wire cmp_trk_dat_ready,
    output wire cmp_lld_book_ready,
    output wire cmp_mem_rtn_ready,
    output reg cmp_trk_sent_valid,
    output reg [`VH_TRK_W-1:0] cmp_trk_sent_trk,
    output reg cmp_trk_rsp_sent_valid,
    output reg [`VH_TRK_W-1:0] cmp_trk_rsp_sent_trk,
    output wire cmp_dbuf_rd_valid,
    output wire [`VH_TRK_W-1:0] cmp_dbuf_rd_trk,
    output wire cmp_dbuf_rd_beat,
    output wire cmp_amo_rd_valid,
    output wire [`VH_TRK_W-1:0] cmp_amo_rd_trk
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  // Header: {tgt, txnid, htid, resp, err}
  localparam HDR_W = VH_NODE_W + VH_TXN_W + VH_HTID_W + VH_RESP_W + VH_ERR_W;
  // Egress beat: {trk, last, beat, poison, data}
  localparam ENT_W = VH_TRK_W + 1 + 1 + VH_PSN_W + VH_BEAT_W;
  localparam DQ_DEPTH = 8;
  localparam DQ_AW = 3;

  // DAT sources
  localparam S_LLD = 2'd0;
  localparam S_MEM = 2'd1;
  localparam S_TRK = 2'd2;
  localparam S_ERR = 2'd3;

  // CompData job states
  localparam J_IDLE = 2'd0;
  localparam J_READ = 2'd1;
  localparam J_WAIT = 2'd2;
  localparam J_SEND = 2'd3;

  // Header table. It is read when a beat is loaded into the output register, and the header
  // half of the flit comes straight from the read port.
  wire [HDR_W-1:0] hdr_new = {
    trk_cmp_hdr_tgt, trk_cmp_hdr_txnid, trk_cmp_hdr_htid, trk_cmp_hdr_resp, trk_cmp_hdr_err
  };
  wire hdr_rd;
  wire [VH_TRK_W-1:0] hdr_rd_trk;
  wire [HDR_W-1:0] hdr_rdata;

  vh_ram_1r1w #(
      .DEPTH(VH_TRK_N),
      .WIDTH(HDR_W)
  ) u_hdr_ram (
      .clk(clk),
      .ram_re(hdr_rd),
      .ram_raddr(hdr_rd_trk),
      .ram_rdata(hdr_rdata),
      .ram_we(trk_cmp_hdr_valid),
      .ram_waddr(trk_cmp_hdr_trk),
      .ram_wdata(hdr_new)
  );

  // Malformed requests: reads and atomics get error CompData, the rest a Comp
  wire err_is_read = (ing_err_opc == VH_REQ_RD_SHARED) || (ing_err_opc == VH_REQ_RD_UNIQUE) ||
      (ing_err_opc == VH_REQ_RD_NOSNP) || (ing_err_opc == VH_REQ_EXCL_LOAD) ||
      (ing_err_opc == VH_REQ_PREFETCH);
  wire err_is_atomic = (ing_err_opc >= VH_REQ_ATOM_ADD) && (ing_err_opc <= VH_REQ_ATOM_UMAX);
  wire err_is_dat = err_is_read || err_is_atomic;

  // RSP channel
  wire rsp_or_free = !cmp_egr_rsp_valid || egr_cmp_rsp_ready;
  wire [2:0] rsp_req = {trk_cmp_rsp_valid, arb_cmp_rsp_valid, ing_err_valid && !err_is_dat};
  wire [2:0] rsp_gnt;
  wire [1:0] rsp_gnt_idx;
  wire rsp_any;

  vh_rr_arb #(
      .N(3)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(rsp_req),
      .arb_take(rsp_or_free),
      .arb_gnt(rsp_gnt),
      .arb_gnt_idx(rsp_gnt_idx),
      .arb_any(rsp_any)
  );

  function automatic [VH_RSP_W-1:0] rsp_flit;
    input [VH_RSP_OPC_W-1:0] opc;
    input [VH_NODE_W-1:0] src;
    input [VH_NODE_W-1:0] tgt;
    input [VH_TXN_W-1:0] txnid;
    input [VH_HTID_W-1:0] htid;
    input [VH_RESP_W-1:0] resp;
    input [VH_ERR_W-1:0] err;
    input [VH_QOS_W-1:0] qos;
    begin
      rsp_flit = {VH_RSP_W{1'b0}};
      rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] = opc;
      rsp_flit[VH_RSP_SRC_LSB+:VH_NODE_W] = src;
      rsp_flit[VH_RSP_TGT_LSB+:VH_NODE_W] = tgt;
      rsp_flit[VH_RSP_TXN_LSB+:VH_TXN_W] = txnid;
      rsp_flit[VH_RSP_HTID_LSB+:VH_HTID_W] = htid;
      rsp_flit[VH_RSP_RESP_LSB+:VH_RESP_W] = resp;
      rsp_flit[VH_RSP_ERR_LSB+:VH_ERR_W] = err;
      rsp_flit[VH_RSP_QOS_LSB+:VH_QOS_W] = qos;
    end
  endfunction

  reg [VH_RSP_W-1:0] rsp_next;
  always @* begin
    case (rsp_gnt_idx)
      2'd0:
      rsp_next = rsp_flit(
        VH_RSP_COMP,
        strap_node_id,
        ing_err_src,
        ing_err_txnid,
        {VH_HTID_W{1'b0}},
        VH_ST_I,
        VH_ERR_DERR,
        {VH_QOS_W{1'b0}}
      );
      2'd1:
      rsp_next = rsp_flit(
        arb_cmp_rsp_opc,
        strap_node_id,
        arb_cmp_rsp_tgt,
        arb_cmp_rsp_txnid,
        {VH_HTID_W{1'b0}},
        VH_ST_I,
        VH_ERR_OK,
        arb_cmp_rsp_qos
      );
      default:
      rsp_next = rsp_flit(
        trk_cmp_rsp_opc,
        strap_node_id,
        trk_cmp_rsp_tgt,
        trk_cmp_rsp_txnid,
        trk_cmp_rsp_htid,
        trk_cmp_rsp_resp,
        trk_cmp_rsp_err,
        {VH_QOS_W{1'b0}}
      );
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmp_egr_rsp_valid <= 1'b0;
    else if (rsp_or_free) cmp_egr_rsp_valid <= rsp_any;
  end

  always @(posedge clk) begin
    if (rsp_or_free && rsp_any) cmp_egr_rsp_flit <= rsp_next;
  end

  assign cmp_arb_rsp_ready = rsp_or_free && rsp_gnt[1];
  assign cmp_trk_rsp_ready = rsp_or_free && rsp_gnt[2];

  // Tracker flits report when egress takes them, so a tracker hands its line on only then
  reg rsp_or_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_or_trk <= 1'b0;
      cmp_trk_rsp_sent_valid <= 1'b0;
    end else begin
      if (rsp_or_free) rsp_or_trk <= rsp_any && rsp_gnt[2];
      cmp_trk_rsp_sent_valid <= cmp_egr_rsp_valid && egr_cmp_rsp_ready && rsp_or_trk;
    end
  end

  always @(posedge clk) begin
    cmp_trk_rsp_sent_trk <= cmp_egr_rsp_flit[VH_RSP_HTID_LSB+:VH_TRK_W];
  end

  // Error CompData job
  reg err_busy;
  reg err_two;
  reg err_beat;
  reg [VH_NODE_W-1:0] err_tgt;
  reg [VH_TXN_W-1:0] err_txnid;
  wire err_take = ing_err_valid && err_is_dat && !err_busy;

  assign cmp_ing_err_ready = err_is_dat ? !err_busy : (rsp_or_free && rsp_gnt[0]);

  // DAT output register and grant
  wire dat_or_free = !cmp_egr_dat_valid || egr_cmp_dat_ready;
  reg [3:0] src_valid;
  reg [ENT_W-1:0] src_ent[0:3];
  reg [1:0] sel;
  reg sel_valid;
  reg locked;
  reg [1:0] lock_src;
  reg mem_prio;
  reg [1:0] rr_ptr;
  reg [1:0] rr_cand;
  integer r;

  always @* begin
    sel       = S_LLD;
    sel_valid = 1'b0;
    rr_cand   = rr_ptr;
    r         = 0;
    if (locked) begin
      sel       = lock_src;
      sel_valid = src_valid[lock_src];
    end else if (mem_prio && src_valid[S_MEM]) begin
      sel       = S_MEM;
      sel_valid = 1'b1;
    end else begin
      for (r = 3; r >= 0; r = r - 1) begin
        rr_cand = rr_ptr + r[1:0];
        if (src_valid[rr_cand]) begin
          sel       = rr_cand;
          sel_valid = 1'b1;
        end
      end
    end
  end

  wire dat_load = dat_or_free && sel_valid;
  wire [ENT_W-1:0] sel_ent = src_ent[sel];
  wire [VH_TRK_W-1:0] ent_trk = sel_ent[ENT_W-1-:VH_TRK_W];
  wire ent_last = sel_ent[ENT_W-1-VH_TRK_W];
  wire ent_beat = sel_ent[VH_BEAT_W+VH_PSN_W];
  wire [VH_PSN_W-1:0] ent_poison = sel_ent[VH_BEAT_W+:VH_PSN_W];
  wire [VH_BEAT_W-1:0] ent_data = sel_ent[VH_BEAT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked   <= 1'b0;
      lock_src <= S_LLD;
      mem_prio <= 1'b0;
      rr_ptr   <= 2'd0;
    end else if (dat_load) begin
      // Memory beats are not locked because a detached read may never send its second beat
      locked   <= !ent_last && (sel != S_MEM);
      lock_src <= sel;
      if (sel == S_MEM) mem_prio <= !ent_last;
      if (!locked) rr_ptr <= sel + 2'd1;
    end
  end

  // A header written in the cycle of its read is taken from the write, so a late rewrite (dirty
  // memory data) still reaches the first beat. Error completions carry their own header.
  assign hdr_rd = dat_load;
  assign hdr_rd_trk = ent_trk;
  wire hdr_fwd = trk_cmp_hdr_valid && (trk_cmp_hdr_trk == ent_trk);
  wire [HDR_W-1:0] err_hdr = {err_tgt, err_txnid, {VH_HTID_W{1'b0}}, VH_ST_I, VH_ERR_DERR};

  reg [VH_DAT_W-1:0] dat_or_flit;
  reg [HDR_W-1:0] dat_or_hdr;
  reg dat_or_own_hdr;
  reg dat_or_sent;
  reg [VH_TRK_W-1:0] dat_or_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_egr_dat_valid <= 1'b0;
      dat_or_sent       <= 1'b0;
    end else if (dat_or_free) begin
      cmp_egr_dat_valid <= sel_valid;
      dat_or_sent       <= sel_valid && ent_last && (sel != S_ERR);
    end
  end

  always @(posedge clk) begin
    if (dat_load) begin
      dat_or_flit                               <= {VH_DAT_W{1'b0}};
      dat_or_flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W] <= VH_DAT_COMP_DATA;
      dat_or_flit[VH_DAT_SRC_LSB+:VH_NODE_W]    <= strap_node_id;
      dat_or_flit[VH_DAT_BEAT_BIT]              <= ent_beat;
      dat_or_flit[VH_DAT_BE_LSB+:VH_BE_W]       <= {VH_BE_W{1'b1}};
      dat_or_flit[VH_DAT_PSN_LSB+:VH_PSN_W]     <= ent_poison;
      dat_or_flit[VH_DAT_DATA_LSB+:VH_BEAT_W]   <= ent_data;
      dat_or_hdr                                <= (sel == S_ERR) ? err_hdr : hdr_new;
      dat_or_own_hdr                            <= (sel == S_ERR) || hdr_fwd;
      dat_or_trk                                <= ent_trk;
    end
  end

  wire [HDR_W-1:0] out_hdr = dat_or_own_hdr ? dat_or_hdr : hdr_rdata;

  reg [VH_DAT_W-1:0] dat_out;

  always @* begin
    dat_out                             = dat_or_flit;
    dat_out[VH_DAT_TGT_LSB+:VH_NODE_W]  = out_hdr[HDR_W-1-:VH_NODE_W];
    dat_out[VH_DAT_TXN_LSB+:VH_TXN_W]   = out_hdr[HDR_W-1-VH_NODE_W-:VH_TXN_W];
    dat_out[VH_DAT_HTID_LSB+:VH_HTID_W] = out_hdr[VH_ERR_W+VH_RESP_W+:VH_HTID_W];
    dat_out[VH_DAT_RESP_LSB+:VH_RESP_W] = out_hdr[VH_ERR_W+:VH_RESP_W];
    dat_out[VH_DAT_ERR_LSB+:VH_ERR_W]   = out_hdr[VH_ERR_W-1:0];
  end

  assign cmp_egr_dat_flit = dat_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmp_trk_sent_valid <= 1'b0;
    else cmp_trk_sent_valid <= cmp_egr_dat_valid && egr_cmp_dat_ready && dat_or_sent;
  end

  always @(posedge clk) begin
    cmp_trk_sent_trk <= dat_or_trk;
  end

  // LLC beats: bypass when the queue is empty, otherwise queue in arrival order
  wire lld_egr = lld_rtn_valid && (lld_rtn_dst == VH_DST_EGR);
  wire [VH_TRK_W-1:0] lld_trk = lld_rtn_idx[VH_TRK_W-1:0];
  wire [ENT_W-1:0] lld_ent = {lld_trk, lld_rtn_last, lld_rtn_beat, lld_rtn_poison, lld_rtn_data};
  wire dq_valid;
  wire [ENT_W-1:0] dq_head;
  wire [DQ_AW:0] dq_level;
  // Bookings keep the queue from filling; the checker watches this ready
  /* verilator lint_off UNUSEDSIGNAL */
  wire dq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire dq_pop = dat_load && (sel == S_LLD) && dq_valid;
  wire dq_push = lld_egr && !(dat_load && (sel == S_LLD) && !dq_valid);

  vh_fifo #(
      .W(ENT_W),
      .DEPTH(DQ_DEPTH)
  ) u_egr_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(dq_push),
      .fifo_in_ready(dq_in_ready),
      .fifo_in_data(lld_ent),
      .fifo_out_valid(dq_valid),
      .fifo_out_ready(dq_pop),
      .fifo_out_data(dq_head),
      .fifo_level(dq_level)
  );

  // Bookings not yet arrived; a line dropped for refetch returns its two
  reg  [DQ_AW:0] booked;
  wire [DQ_AW:0] booked_add = lld_cmp_book_valid ? 4'd2 : 4'd0;
  wire [DQ_AW:0] booked_sub = (lld_cmp_unbook_valid ? 4'd2 : 4'd0) + {{DQ_AW{1'b0}}, lld_egr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) booked <= {(DQ_AW + 1) {1'b0}};
    else booked <= booked + booked_add - booked_sub;
  end

  assign cmp_lld_book_ready = ({1'b0, dq_level} + {1'b0, booked}) <= (DQ_DEPTH - 2);

  // Memory beats
  wire mem_egr = mem_rtn_valid && (mem_rtn_dst == VH_DST_EGR);
  assign cmp_mem_rtn_ready = dat_load && (sel == S_MEM);

  // CompData job from a line buffer or the old value
  reg [1:0] job_state;
  reg [VH_TRK_W-1:0] job_trk;
  reg job_src;
  reg job_rd_beat;
  reg job_rt_beat;
  reg job_tx_beat;
  reg [VH_BEAT_W-1:0] land_data[0:1];
  reg [VH_PSN_W-1:0] land_poison[0:1];
  wire job_take = trk_cmp_dat_valid && (job_state == J_IDLE);
  wire job_two = !job_src;

  assign cmp_trk_dat_ready = (job_state == J_IDLE);
  assign cmp_dbuf_rd_valid = (job_state == J_READ) && !job_src;
  assign cmp_dbuf_rd_trk = job_trk;
  assign cmp_dbuf_rd_beat = job_rd_beat;
  assign cmp_amo_rd_valid = (job_state == J_READ) && job_src;
  assign cmp_amo_rd_trk = job_trk;

  wire job_rd_take = cmp_dbuf_rd_valid && dbuf_cmp_rd_ready;
  wire job_rd_end = cmp_amo_rd_valid || (job_rd_take && job_rd_beat);
  wire job_rtn = (dbuf_cmp_rd_rvalid && !job_src) || (amo_cmp_rd_rvalid && job_src);
  wire job_rtn_end = job_rtn && (job_src || job_rt_beat);
  wire job_tx = dat_load && (sel == S_TRK);
  wire job_tx_end = job_tx && (!job_two || job_tx_beat);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state   <= J_IDLE;
      job_rd_beat <= 1'b0;
      job_rt_beat <= 1'b0;
      job_tx_beat <= 1'b0;
    end else begin
      case (job_state)
        J_IDLE:
        if (job_take) begin
          job_state   <= trk_cmp_dat_poison ? J_SEND : J_READ;
          job_rd_beat <= 1'b0;
          job_rt_beat <= 1'b0;
          job_tx_beat <= 1'b0;
        end
        J_READ: begin
          if (job_rd_take) job_rd_beat <= 1'b1;
          if (job_rtn) job_rt_beat <= 1'b1;
          if (job_rd_end) job_state <= J_WAIT;
        end
        J_WAIT: begin
          if (job_rtn) job_rt_beat <= 1'b1;
          if (job_rtn_end) job_state <= J_SEND;
        end
        default: begin
          if (job_tx) job_tx_beat <= 1'b1;
          if (job_tx_end) job_state <= J_IDLE;
        end
      endcase
    end
  end

  // A forced-poison CompData (timeout) does not read the buffer at all
  always @(posedge clk) begin
    if (job_take) begin
      job_trk <= trk_cmp_dat_trk;
      job_src <= trk_cmp_dat_src;
      if (trk_cmp_dat_poison) begin
        land_data[0]   <= {VH_BEAT_W{1'b0}};
        land_data[1]   <= {VH_BEAT_W{1'b0}};
        land_poison[0] <= {VH_PSN_W{1'b1}};
        land_poison[1] <= {VH_PSN_W{1'b1}};
      end
    end else if (job_rtn && job_state != J_IDLE && job_state != J_SEND) begin
      if (job_src) begin
        land_data[0]   <= {{(VH_BEAT_W - VH_CHUNK_W) {1'b0}}, amo_cmp_rd_data};
        land_poison[0] <= {{(VH_PSN_W - 1) {1'b0}}, amo_cmp_rd_poison};
      end else begin
        land_data[job_rt_beat]   <= dbuf_rd_data;
        land_poison[job_rt_beat] <= dbuf_rd_poison;
      end
    end
  end

  // Error job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_busy <= 1'b0;
      err_beat <= 1'b0;
    end else if (err_take) begin
      err_busy <= 1'b1;
      err_beat <= 1'b0;
    end else if (dat_load && sel == S_ERR) begin
      err_beat <= 1'b1;
      if (!err_two || err_beat) err_busy <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (err_take) begin
      err_two   <= err_is_read;
      err_tgt   <= ing_err_src;
      err_txnid <= ing_err_txnid;
    end
  end

  // Source table
  always @* begin
    src_valid[S_LLD] = dq_valid || lld_egr;
    src_ent[S_LLD] = dq_valid ? dq_head : lld_ent;

    src_valid[S_MEM] = mem_egr;
    src_ent[S_MEM] = {mem_rtn_trk, mem_rtn_last, mem_rtn_beat, mem_rtn_poison, mem_rtn_data};

    src_valid[S_TRK] = (job_state == J_SEND);
    src_ent[S_TRK] = {
      job_trk,
      !job_two || job_tx_beat,
      job_tx_beat,
      land_poison[job_tx_beat],
      land_data[job_tx_beat]
    };

    src_valid[S_ERR] = err_busy;
    src_ent[S_ERR] = {
      {VH_TRK_W{1'b0}}, !err_two || err_beat, err_beat, {VH_PSN_W{1'b1}}, {VH_BEAT_W{1'b0}}
    };
  end

endmodule
