// Completion generator: builds every outbound RSP and DAT flit. RSP sources share one output
// register in round-robin order. DAT beats come from the LLC (booked, through a small egress
// queue that an empty queue bypasses), from memory, from a line buffer or the atomic old
// value, and from error completions; a line is granted whole, so its two beats leave together.
// We note which beats of a streamed memory read have left, so that a timeout close sends only
// the others. A read served dirty from the write queue goes out UD from its first beat, ahead
// of the tracker's header rewrite.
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
    input wire [`VH_TRK_W-1:0] trk_cmp_rsp_trk,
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
    input wire [1:0] mem_cmp_rtn_valid,
    input wire [2*`VH_TRK_W-1:0] mem_cmp_rtn_trk,
    input wire mem_cmp_rd_dirty_valid,
    input wire [`VH_TRK_W-1:0] mem_cmp_rd_dirty_trk,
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
  localparam HEADER_W = VH_NODE_W + VH_TXN_W + VH_HTID_W + VH_RESP_W + VH_ERR_W;
  // Egress beat: {trk, last, beat, poison, data}
  localparam ENTRY_W = VH_TRK_W + 1 + 1 + VH_PSN_W + VH_BEAT_W;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_AW = 3;

  // DAT sources
  localparam SOURCE_N = 4;
  localparam SOURCE_W = 2;
  localparam [SOURCE_W-1:0] SOURCE_LLD = 2'd0;
  localparam [SOURCE_W-1:0] SOURCE_MEM = 2'd1;
  localparam [SOURCE_W-1:0] SOURCE_TRK = 2'd2;
  localparam [SOURCE_W-1:0] SOURCE_ERR = 2'd3;

  // CompData job states
  localparam JOB_STATE_W = 2;
  localparam [JOB_STATE_W-1:0] JOB_IDLE = 2'd0;
  localparam [JOB_STATE_W-1:0] JOB_READ = 2'd1;
  localparam [JOB_STATE_W-1:0] JOB_WAIT = 2'd2;
  localparam [JOB_STATE_W-1:0] JOB_SEND = 2'd3;

  // Header table. It is read when a beat is loaded into the output register, and the header
  // half of the flit comes straight from the read port.
  wire [HEADER_W-1:0] header_new = {
    trk_cmp_hdr_tgt, trk_cmp_hdr_txnid, trk_cmp_hdr_htid, trk_cmp_hdr_resp, trk_cmp_hdr_err
  };
  wire header_read;
  wire [VH_TRK_W-1:0] header_read_trk;
  wire [HEADER_W-1:0] header_rdata;

  vh_ram_1r1w #(
      .DEPTH(VH_TRK_N),
      .WIDTH(HEADER_W)
  ) u_header_ram (
      .clk(clk),
      .ram_re(header_read),
      .ram_raddr(header_read_trk),
      .ram_rdata(header_rdata),
      .ram_we(trk_cmp_hdr_valid),
      .ram_waddr(trk_cmp_hdr_trk),
      .ram_wdata(header_new)
  );

  // Malformed requests: reads and atomics get error CompData, the rest a Comp
  wire err_is_read = (ing_err_opc == VH_REQ_RD_SHARED) || (ing_err_opc == VH_REQ_RD_UNIQUE) ||
      (ing_err_opc == VH_REQ_RD_NOSNP) || (ing_err_opc == VH_REQ_EXCL_LOAD) ||
      (ing_err_opc == VH_REQ_PREFETCH);
  wire err_is_atomic = (ing_err_opc >= VH_REQ_ATOM_ADD) && (ing_err_opc <= VH_REQ_ATOM_UMAX);
  wire err_is_dat = err_is_read || err_is_atomic;

  // RSP channel
  wire rsp_out_free = !cmp_egr_rsp_valid || egr_cmp_rsp_ready;
  wire [2:0] rsp_request = {trk_cmp_rsp_valid, arb_cmp_rsp_valid, ing_err_valid && !err_is_dat};
  wire [2:0] rsp_grant;
  wire [1:0] rsp_grant_idx;
  wire rsp_any;

  vh_rr_arb #(
      .N(3)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(rsp_request),
      .arb_take(rsp_out_free),
      .arb_gnt(rsp_grant),
      .arb_gnt_idx(rsp_grant_idx),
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
    case (rsp_grant_idx)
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
    else if (rsp_out_free) cmp_egr_rsp_valid <= rsp_any;
  end

  always @(posedge clk) begin
    if (rsp_out_free && rsp_any) cmp_egr_rsp_flit <= rsp_next;
  end

  assign cmp_arb_rsp_ready = rsp_out_free && rsp_grant[1];
  assign cmp_trk_rsp_ready = rsp_out_free && rsp_grant[2];

  // Tracker flits report when egress takes them, so a tracker hands its line on only then.
  // The tracker travels beside the flit because an error completion carries htid 0.
  reg rsp_out_from_trk;
  reg [VH_TRK_W-1:0] rsp_out_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_out_from_trk <= 1'b0;
      cmp_trk_rsp_sent_valid <= 1'b0;
    end else begin
      if (rsp_out_free) rsp_out_from_trk <= rsp_any && rsp_grant[2];
      cmp_trk_rsp_sent_valid <= cmp_egr_rsp_valid && egr_cmp_rsp_ready && rsp_out_from_trk;
    end
  end

  always @(posedge clk) begin
    if (rsp_out_free && rsp_any) rsp_out_trk <= trk_cmp_rsp_trk;
    cmp_trk_rsp_sent_trk <= rsp_out_trk;
  end

  // Error CompData job
  reg err_busy;
  reg err_two;
  reg err_beat;
  reg [VH_NODE_W-1:0] err_tgt;
  reg [VH_TXN_W-1:0] err_txnid;
  wire err_take = ing_err_valid && err_is_dat && !err_busy;

  assign cmp_ing_err_ready = err_is_dat ? !err_busy : (rsp_out_free && rsp_grant[0]);

  // DAT output register and grant
  wire dat_out_free = !cmp_egr_dat_valid || egr_cmp_dat_ready;
  reg [SOURCE_N-1:0] source_valid;
  reg [ENTRY_W-1:0] source_entry[0:SOURCE_N-1];
  reg [SOURCE_W-1:0] selected;
  reg selected_valid;
  reg locked;
  reg [SOURCE_W-1:0] locked_source;
  reg mem_priority;
  reg [SOURCE_W-1:0] rr_ptr;
  reg [SOURCE_W-1:0] rr_candidate;
  integer r;

  always @* begin
    selected       = SOURCE_LLD;
    selected_valid = 1'b0;
    rr_candidate   = rr_ptr;
    r              = 0;
    if (locked) begin
      selected       = locked_source;
      selected_valid = source_valid[locked_source];
    end else if (mem_priority && source_valid[SOURCE_MEM]) begin
      selected       = SOURCE_MEM;
      selected_valid = 1'b1;
    end else begin
      for (r = SOURCE_N - 1; r >= 0; r = r - 1) begin
        rr_candidate = rr_ptr + r[SOURCE_W-1:0];
        if (source_valid[rr_candidate]) begin
          selected       = rr_candidate;
          selected_valid = 1'b1;
        end
      end
    end
  end

  wire dat_load = dat_out_free && selected_valid;
  wire [ENTRY_W-1:0] selected_entry = source_entry[selected];
  wire [VH_TRK_W-1:0] entry_trk = selected_entry[ENTRY_W-1-:VH_TRK_W];
  wire entry_last = selected_entry[ENTRY_W-1-VH_TRK_W];
  wire entry_beat = selected_entry[VH_BEAT_W+VH_PSN_W];
  wire [VH_PSN_W-1:0] entry_poison = selected_entry[VH_BEAT_W+:VH_PSN_W];
  wire [VH_BEAT_W-1:0] entry_data = selected_entry[VH_BEAT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked <= 1'b0;
      locked_source <= SOURCE_LLD;
      mem_priority <= 1'b0;
      rr_ptr <= 2'd0;
    end else if (dat_load) begin
      // Memory beats are not locked because a detached read may never send its second beat
      locked <= !entry_last && (selected != SOURCE_MEM);
      locked_source <= selected;
      if (selected == SOURCE_MEM) mem_priority <= !entry_last;
      if (!locked) rr_ptr <= selected + 2'd1;
    end
  end

  // Served dirty reads. The memory interface gives notice a few cycles before the first beat,
  // but the tracker's rewrite of the header to UD can lose its port to pipeline headers and
  // land after either beat. Until it lands we send the tracker's UC beats as UD, and the
  // rewrite is not taken as the header of a new line.
  reg [VH_TRK_N-1:0] rewrite_due;
  wire header_rewrite = trk_cmp_hdr_valid && rewrite_due[trk_cmp_hdr_trk];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rewrite_due <= {VH_TRK_N{1'b0}};
    else begin
      if (trk_cmp_hdr_valid) rewrite_due[trk_cmp_hdr_trk] <= 1'b0;
      if (mem_cmp_rd_dirty_valid) rewrite_due[mem_cmp_rd_dirty_trk] <= 1'b1;
    end
  end

  // A header written in the cycle of its read is taken from the write. Error completions
  // carry their own header.
  assign header_read = dat_load;
  assign header_read_trk = entry_trk;
  wire header_forward = trk_cmp_hdr_valid && (trk_cmp_hdr_trk == entry_trk);
  wire [HEADER_W-1:0] err_header = {err_tgt, err_txnid, {VH_HTID_W{1'b0}}, VH_ST_I, VH_ERR_DERR};

  reg [VH_DAT_W-1:0] dat_out_body;
  reg [HEADER_W-1:0] dat_out_header;
  reg dat_out_own_header;
  reg dat_out_dirty;
  reg dat_out_sent;
  reg [VH_TRK_W-1:0] dat_out_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_egr_dat_valid <= 1'b0;
      dat_out_sent      <= 1'b0;
    end else if (dat_out_free) begin
      cmp_egr_dat_valid <= selected_valid;
      dat_out_sent      <= selected_valid && entry_last && (selected != SOURCE_ERR);
    end
  end

  always @(posedge clk) begin
    if (dat_load) begin
      dat_out_body <= {VH_DAT_W{1'b0}};
      dat_out_body[VH_DAT_OPC_LSB+:VH_DAT_OPC_W] <= VH_DAT_COMP_DATA;
      dat_out_body[VH_DAT_SRC_LSB+:VH_NODE_W] <= strap_node_id;
      dat_out_body[VH_DAT_BEAT_BIT] <= entry_beat;
      dat_out_body[VH_DAT_BE_LSB+:VH_BE_W] <= {VH_BE_W{1'b1}};
      dat_out_body[VH_DAT_PSN_LSB+:VH_PSN_W] <= entry_poison;
      dat_out_body[VH_DAT_DATA_LSB+:VH_BEAT_W] <= entry_data;
      dat_out_header <= (selected == SOURCE_ERR) ? err_header : header_new;
      dat_out_own_header <= (selected == SOURCE_ERR) || header_forward;
      dat_out_dirty <= (selected != SOURCE_ERR) && rewrite_due[entry_trk];
      dat_out_trk <= entry_trk;
    end
  end

  wire [HEADER_W-1:0] out_header = dat_out_own_header ? dat_out_header : header_rdata;
  wire [VH_RESP_W-1:0] header_resp = out_header[VH_ERR_W+:VH_RESP_W];
  wire [VH_RESP_W-1:0] out_resp = (dat_out_dirty && (header_resp == VH_ST_UC)) ? VH_ST_UD :
      header_resp;

  reg [VH_DAT_W-1:0] dat_out_flit;

  always @* begin
    dat_out_flit                             = dat_out_body;
    dat_out_flit[VH_DAT_TGT_LSB+:VH_NODE_W]  = out_header[HEADER_W-1-:VH_NODE_W];
    dat_out_flit[VH_DAT_TXN_LSB+:VH_TXN_W]   = out_header[HEADER_W-1-VH_NODE_W-:VH_TXN_W];
    dat_out_flit[VH_DAT_HTID_LSB+:VH_HTID_W] = out_header[VH_ERR_W+VH_RESP_W+:VH_HTID_W];
    dat_out_flit[VH_DAT_RESP_LSB+:VH_RESP_W] = out_resp;
    dat_out_flit[VH_DAT_ERR_LSB+:VH_ERR_W]   = out_header[VH_ERR_W-1:0];
  end

  assign cmp_egr_dat_flit = dat_out_flit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmp_trk_sent_valid <= 1'b0;
    else cmp_trk_sent_valid <= cmp_egr_dat_valid && egr_cmp_dat_ready && dat_out_sent;
  end

  always @(posedge clk) begin
    cmp_trk_sent_trk <= dat_out_trk;
  end

  // LLC beats: bypass when the queue is empty, otherwise queue in arrival order
  wire lld_egr = lld_rtn_valid && (lld_rtn_dst == VH_DST_EGR);
  wire [VH_TRK_W-1:0] lld_trk = lld_rtn_idx[VH_TRK_W-1:0];
  wire [ENTRY_W-1:0] lld_entry = {
    lld_trk, lld_rtn_last, lld_rtn_beat, lld_rtn_poison, lld_rtn_data
  };
  wire queue_valid;
  wire [ENTRY_W-1:0] queue_head;
  wire [QUEUE_AW:0] queue_level;
  // Bookings keep the queue from filling; the checker watches this ready
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_pop = dat_load && (selected == SOURCE_LLD) && queue_valid;
  wire queue_push = lld_egr && !(dat_load && (selected == SOURCE_LLD) && !queue_valid);

  vh_fifo #(
      .W(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_egr_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(queue_push),
      .fifo_in_ready(queue_in_ready),
      .fifo_in_data(lld_entry),
      .fifo_out_valid(queue_valid),
      .fifo_out_ready(queue_pop),
      .fifo_out_data(queue_head),
      .fifo_level(queue_level)
  );

  // Bookings not yet arrived; a line dropped for refetch returns its two
  reg [QUEUE_AW:0] booked;
  wire [QUEUE_AW:0] booked_add = lld_cmp_book_valid ? 4'd2 : 4'd0;
  wire [QUEUE_AW:0] booked_sub = (lld_cmp_unbook_valid ? 4'd2 : 4'd0) + {{QUEUE_AW{1'b0}}, lld_egr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) booked <= {(QUEUE_AW + 1) {1'b0}};
    else booked <= booked + booked_add - booked_sub;
  end

  assign cmp_lld_book_ready = ({1'b0, queue_level} + {1'b0, booked}) <= (QUEUE_DEPTH - 2);

  // Memory beats
  wire mem_egr = mem_rtn_valid && (mem_rtn_dst == VH_DST_EGR);
  assign cmp_mem_rtn_ready = dat_load && (selected == SOURCE_MEM);

  // Streamed beats per tracker. A close waits until the return queue holds no live beat of its
  // tracker, because beats taken from R before the timeout still go out. The detach reaches
  // the queue a cycle before the tracker can hand us the close, so the queue shows only those
  // beats by then, no beat of the read loads once the job is taken, and these bits are exact
  // when we look at them.
  wire mem_load = dat_load && (selected == SOURCE_MEM);
  wire job_take;
  reg [VH_TRK_N-1:0] streamed_first;
  reg [VH_TRK_N-1:0] streamed_whole;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streamed_first <= {VH_TRK_N{1'b0}};
      streamed_whole <= {VH_TRK_N{1'b0}};
    end else begin
      // A header that follows a whole line starts the tracker's next line, unless it is the
      // rewrite of that line
      if (trk_cmp_hdr_valid && !header_rewrite) streamed_whole[trk_cmp_hdr_trk] <= 1'b0;
      if (job_take) begin
        streamed_first[trk_cmp_dat_trk] <= 1'b0;
        streamed_whole[trk_cmp_dat_trk] <= 1'b0;
      end
      if (mem_load) begin
        streamed_first[entry_trk] <= !entry_last;
        streamed_whole[entry_trk] <= entry_last;
      end
    end
  end

  // A header written with the close starts a new line, so nothing of it has been streamed
  wire job_close = trk_cmp_dat_poison && !trk_cmp_dat_src;
  wire job_new_line = trk_cmp_hdr_valid && !header_rewrite && (trk_cmp_hdr_trk == trk_cmp_dat_trk);
  wire job_skip_first = job_close && streamed_first[trk_cmp_dat_trk];
  wire job_skip_whole = job_close && streamed_whole[trk_cmp_dat_trk] && !job_new_line;

  // CompData job from a line buffer or the old value
  reg [JOB_STATE_W-1:0] job_state;
  reg [VH_TRK_W-1:0] job_trk;
  reg job_source;
  reg job_read_beat;
  reg job_return_beat;
  reg job_send_beat;
  reg [VH_BEAT_W-1:0] landed_data[0:1];
  reg [VH_PSN_W-1:0] landed_poison[0:1];
  wire job_queued = (mem_cmp_rtn_valid[0] && (mem_cmp_rtn_trk[0+:VH_TRK_W] == trk_cmp_dat_trk)) ||
      (mem_cmp_rtn_valid[1] && (mem_cmp_rtn_trk[VH_TRK_W+:VH_TRK_W] == trk_cmp_dat_trk));
  wire job_hold = trk_cmp_dat_poison && !trk_cmp_dat_src && job_queued;
  assign job_take = trk_cmp_dat_valid && (job_state == JOB_IDLE) && !job_hold;
  wire job_two = !job_source;

  assign cmp_trk_dat_ready = (job_state == JOB_IDLE) && !job_hold;
  assign cmp_dbuf_rd_valid = (job_state == JOB_READ) && !job_source;
  assign cmp_dbuf_rd_trk = job_trk;
  assign cmp_dbuf_rd_beat = job_read_beat;
  assign cmp_amo_rd_valid = (job_state == JOB_READ) && job_source;
  assign cmp_amo_rd_trk = job_trk;

  wire job_read_take = cmp_dbuf_rd_valid && dbuf_cmp_rd_ready;
  wire job_read_end = cmp_amo_rd_valid || (job_read_take && job_read_beat);
  wire job_return = (dbuf_cmp_rd_rvalid && !job_source) || (amo_cmp_rd_rvalid && job_source);
  wire job_return_end = job_return && (job_source || job_return_beat);
  wire job_send = dat_load && (selected == SOURCE_TRK);
  wire job_send_end = job_send && (!job_two || job_send_beat);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state <= JOB_IDLE;
      job_read_beat <= 1'b0;
      job_return_beat <= 1'b0;
      job_send_beat <= 1'b0;
    end else begin
      case (job_state)
        JOB_IDLE:
        if (job_take && !job_skip_whole) begin
          job_state <= trk_cmp_dat_poison ? JOB_SEND : JOB_READ;
          job_read_beat <= 1'b0;
          job_return_beat <= 1'b0;
          job_send_beat <= job_skip_first;
        end
        JOB_READ: begin
          if (job_read_take) job_read_beat <= 1'b1;
          if (job_return) job_return_beat <= 1'b1;
          if (job_read_end) job_state <= JOB_WAIT;
        end
        JOB_WAIT: begin
          if (job_return) job_return_beat <= 1'b1;
          if (job_return_end) job_state <= JOB_SEND;
        end
        default: begin
          if (job_send) job_send_beat <= 1'b1;
          if (job_send_end) job_state <= JOB_IDLE;
        end
      endcase
    end
  end

  // A forced-poison CompData (timeout) does not read the buffer at all
  always @(posedge clk) begin
    if (job_take) begin
      job_trk <= trk_cmp_dat_trk;
      job_source <= trk_cmp_dat_src;
      if (trk_cmp_dat_poison) begin
        landed_data[0]   <= {VH_BEAT_W{1'b0}};
        landed_data[1]   <= {VH_BEAT_W{1'b0}};
        landed_poison[0] <= {VH_PSN_W{1'b1}};
        landed_poison[1] <= {VH_PSN_W{1'b1}};
      end
    end else if (job_return && job_state != JOB_IDLE && job_state != JOB_SEND) begin
      if (job_source) begin
        landed_data[0]   <= {{(VH_BEAT_W - VH_CHUNK_W) {1'b0}}, amo_cmp_rd_data};
        landed_poison[0] <= {{(VH_PSN_W - 1) {1'b0}}, amo_cmp_rd_poison};
      end else begin
        landed_data[job_return_beat]   <= dbuf_rd_data;
        landed_poison[job_return_beat] <= dbuf_rd_poison;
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
    end else if (dat_load && selected == SOURCE_ERR) begin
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
    source_valid[SOURCE_LLD] = queue_valid || lld_egr;
    source_entry[SOURCE_LLD] = queue_valid ? queue_head : lld_entry;

    source_valid[SOURCE_MEM] = mem_egr;
    source_entry[SOURCE_MEM] = {
      mem_rtn_trk, mem_rtn_last, mem_rtn_beat, mem_rtn_poison, mem_rtn_data
    };

    source_valid[SOURCE_TRK] = (job_state == JOB_SEND);
    source_entry[SOURCE_TRK] = {
      job_trk,
      !job_two || job_send_beat,
      job_send_beat,
      landed_poison[job_send_beat],
      landed_data[job_send_beat]
    };

    source_valid[SOURCE_ERR] = err_busy;
    source_entry[SOURCE_ERR] = {
      {VH_TRK_W{1'b0}}, !err_two || err_beat, err_beat, {VH_PSN_W{1'b1}}, {VH_BEAT_W{1'b0}}
    };
  end

endmodule
