// Mesh ingress: link credits, the request buffer, request decode and the malformed-input
// filter. Well-formed requests go to the arbiter and malformed ones from a real requester to
// the completion generator, both through output registers. RSP and DAT flits pass through
// one register with no backpressure once their source and opcode are checked, and inbound
// snoops are only logged.
`include "vh_widths.vh"

module vh_ing (
    input wire clk,
    input wire rst_n,
    // The target field of inbound flits is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_NODE_W-1:0] strap_node_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_SLICE_W-1:0] strap_slice_idx,
    input wire req_in_valid,
    input wire [`VH_REQ_W-1:0] req_in_flit,
    output wire req_in_crd,
    input wire snp_in_valid,
    // Inbound snoops are dropped, so only the fields for the log are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_SNP_W-1:0] snp_in_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire snp_in_crd,
    input wire rsp_in_valid,
    input wire [`VH_RSP_W-1:0] rsp_in_flit,
    output wire rsp_in_crd,
    input wire dat_in_valid,
    input wire [`VH_DAT_W-1:0] dat_in_flit,
    output wire dat_in_crd,
    input wire dir_init_done,
    input wire [`VH_RQ_N-1:0] fence_nodes,
    input wire arb_ing_req_ready,
    input wire cmp_ing_err_ready,
    output reg ing_req_valid,
    output reg [`VH_REQ_W-1:0] ing_req_flit,
    output reg ing_arb_hold_add_valid,
    output reg [`VH_RQ_W-1:0] ing_arb_hold_add_requester,
    output reg [`VH_QOS_W-1:0] ing_arb_hold_add_qos,
    output reg ing_arb_hold_drop_valid,
    output reg [`VH_RQ_W-1:0] ing_arb_hold_drop_requester,
    output reg [`VH_QOS_W-1:0] ing_arb_hold_drop_qos,
    output reg ing_err_valid,
    output reg [`VH_REQ_OPC_W-1:0] ing_err_opc,
    output reg [`VH_NODE_W-1:0] ing_err_src,
    output reg [`VH_TXN_W-1:0] ing_err_txnid,
    output reg ing_rsp_valid,
    output reg [`VH_RSP_W-1:0] ing_rsp_flit,
    output reg ing_dat_valid,
    output reg [`VH_DAT_W-1:0] ing_dat_flit,
    // Tracker named by a beat passed on this cycle, for its timeout
    output reg ing_dat_hint_valid,
    output reg [`VH_TRK_W-1:0] ing_dat_hint_trk,
    output reg ing_ev_valid,
    output reg [`VH_EV_W-1:0] ing_ev_class,
    output reg [`VH_PA_W-1:0] ing_ev_addr,
    output reg [`VH_NODE_W-1:0] ing_ev_node,
    output reg [`VH_EV_INFO_W-1:0] ing_ev_info,
    output reg [`VH_EV_N-1:0] ing_ev_cnt
);

  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_func.vh"

  // Channel numbers in event info
  localparam [1:0] CHANNEL_REQ = 2'd0;
  localparam [1:0] CHANNEL_SNP = 2'd1;
  localparam [1:0] CHANNEL_RSP = 2'd2;
  localparam [1:0] CHANNEL_DAT = 2'd3;

  localparam FIFO_AW = $clog2(VH_ING_DEPTH);
  localparam [VH_NODE_W-1:0] REQUESTER_LIMIT = VH_RQ_N[VH_NODE_W-1:0];
  localparam [VH_NODE_W-1:0] IO_BASE = VH_IO_BASE[VH_NODE_W-1:0];

  // Link credits
  wire req_accept;
  wire snp_accept;
  wire rsp_accept;
  wire dat_accept;
  wire req_pop;

  vh_ing_crd u_req_crd (
      .clk(clk),
      .rst_n(rst_n),
      .credit_init_done(dir_init_done),
      .credit_arrive(req_in_valid),
      .credit_accept(req_accept),
      .credit_release(req_pop),
      .credit_pulse(req_in_crd)
  );

  vh_ing_crd u_snp_crd (
      .clk(clk),
      .rst_n(rst_n),
      .credit_init_done(dir_init_done),
      .credit_arrive(snp_in_valid),
      .credit_accept(snp_accept),
      .credit_release(snp_accept),
      .credit_pulse(snp_in_crd)
  );

  vh_ing_crd u_rsp_crd (
      .clk(clk),
      .rst_n(rst_n),
      .credit_init_done(dir_init_done),
      .credit_arrive(rsp_in_valid),
      .credit_accept(rsp_accept),
      .credit_release(rsp_accept),
      .credit_pulse(rsp_in_crd)
  );

  vh_ing_crd u_dat_crd (
      .clk(clk),
      .rst_n(rst_n),
      .credit_init_done(dir_init_done),
      .credit_arrive(dat_in_valid),
      .credit_accept(dat_accept),
      .credit_release(dat_accept),
      .credit_pulse(dat_in_crd)
  );

  // Request buffer
  wire req_buf_valid;
  wire [VH_REQ_W-1:0] req_buf_flit;
  // Credits bound the buffer, so the ready and the level are only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire req_buf_ready;
  wire [FIFO_AW:0] req_buf_level;
  /* verilator lint_on UNUSEDSIGNAL */

  vh_fifo #(
      .W(VH_REQ_W),
      .DEPTH(VH_ING_DEPTH)
  ) u_req_buf (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(req_accept),
      .fifo_in_ready(req_buf_ready),
      .fifo_in_data(req_in_flit),
      .fifo_out_valid(req_buf_valid),
      .fifo_out_ready(req_pop),
      .fifo_out_data(req_buf_flit),
      .fifo_level(req_buf_level)
  );

  // Request fields
  wire [VH_REQ_OPC_W-1:0] decode_opc = req_buf_flit[VH_REQ_OPC_LSB+:VH_REQ_OPC_W];
  wire [VH_NODE_W-1:0] decode_src = req_buf_flit[VH_REQ_SRC_LSB+:VH_NODE_W];
  wire [VH_TXN_W-1:0] decode_txnid = req_buf_flit[VH_REQ_TXN_LSB+:VH_TXN_W];
  wire [VH_REQ_SIZE_W-1:0] decode_size = req_buf_flit[VH_REQ_SIZE_LSB+:VH_REQ_SIZE_W];
  wire [VH_PA_W-1:0] decode_addr = req_buf_flit[VH_REQ_ADDR_LSB+:VH_PA_W];

  // Opcode groups
  wire decode_line_op = (decode_opc <= VH_REQ_PREFETCH) && (decode_opc != VH_REQ_RD_NOSNP) &&
      (decode_opc != VH_REQ_WR_NOSNP_PTL);
  wire decode_sized_op = (decode_opc == VH_REQ_RD_NOSNP) || (decode_opc == VH_REQ_WR_NOSNP_PTL);
  wire decode_atomic = (decode_opc >= VH_REQ_ATOM_ADD) && (decode_opc <= VH_REQ_ATOM_UMAX);
  wire decode_known = decode_line_op || decode_sized_op || decode_atomic;
  wire decode_nosnp = decode_sized_op || (decode_opc == VH_REQ_WR_NOSNP_FULL);
  wire decode_io_op = decode_nosnp || decode_atomic || (decode_opc == VH_REQ_CLEAN_SHARED) ||
      (decode_opc == VH_REQ_MAKE_INVALID);

  // Size and alignment
  wire [5:0] decode_align_mask = ~(6'h3f << decode_size);
  wire decode_aligned = ((decode_addr[5:0] & decode_align_mask) == 6'h00);
  wire decode_size_ok = decode_line_op ? ((decode_size == VH_SIZE_LINE) && (decode_addr[5:0] == 6'h00)) :
      decode_sized_op ? ((decode_size <= VH_SIZE_LINE) && decode_aligned) :
      (((decode_size == 3'd2) || (decode_size == 3'd3)) && decode_aligned);

  // Slice hash
  wire [VH_SLICE_W-1:0] decode_slice = decode_addr[VH_LINE_LSB+:VH_SLICE_W] ^ vh_fold_sla(
      decode_addr[VH_SLA_LSB+:VH_SLA_W]
  );
  wire decode_slice_ok = (decode_slice == strap_slice_idx);

  // Source checks
  wire decode_node_ok = (decode_src < REQUESTER_LIMIT);
  wire decode_fenced = decode_node_ok && fence_nodes[decode_src[VH_RQ_W-1:0]];
  wire decode_is_io = (decode_src >= IO_BASE);
  wire decode_kind_ok = decode_is_io ? decode_io_op : !decode_nosnp;

  // Malformed classes in order of precedence
  reg decode_bad;
  reg [VH_EV_W-1:0] decode_class;
  always @* begin
    decode_bad   = 1'b1;
    decode_class = VH_EV_UNKNOWN_OPC;
    if (decode_fenced) decode_class = VH_EV_FENCED;
    else if (!decode_known) decode_class = VH_EV_UNKNOWN_OPC;
    else if (!decode_size_ok) decode_class = VH_EV_BAD_SIZE;
    else if (!decode_slice_ok) decode_class = VH_EV_WRONG_SLICE;
    else if (!decode_kind_ok) decode_class = VH_EV_BAD_SRC_KIND;
    else decode_bad = 1'b0;
  end

  wire decode_drop = !decode_node_ok;
  wire decode_err = decode_node_ok && decode_bad;
  wire decode_good = decode_node_ok && !decode_bad;

  // Request and error output registers
  wire req_slot_free = !ing_req_valid || arb_ing_req_ready;
  wire err_slot_free = !ing_err_valid || cmp_ing_err_ready;

  assign req_pop = req_buf_valid && (decode_drop || (decode_good && req_slot_free) ||
      (decode_err && err_slot_free));

  wire req_load = req_pop && decode_good;
  wire err_load = req_pop && decode_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ing_req_valid <= 1'b0;
    else if (req_load) ing_req_valid <= 1'b1;
    else if (arb_ing_req_ready) ing_req_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (req_load) ing_req_flit <= req_buf_flit;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ing_err_valid <= 1'b0;
    else if (err_load) ing_err_valid <= 1'b1;
    else if (cmp_ing_err_ready) ing_err_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (err_load) begin
      ing_err_opc   <= decode_opc;
      ing_err_src   <= decode_src;
      ing_err_txnid <= decode_txnid;
    end
  end

  // Credited requests taken at the port and credited ones dropped as malformed, for the
  // arbiter's grant hold. A source past the requesters is dropped without a count.
  wire [VH_NODE_W-1:0] arrive_src = req_in_flit[VH_REQ_SRC_LSB+:VH_NODE_W];
  wire arrive_credited = req_accept && req_in_flit[VH_REQ_CRD_BIT] && (arrive_src < REQUESTER_LIMIT);
  wire drop_credited = err_load && req_buf_flit[VH_REQ_CRD_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_arb_hold_add_valid  <= 1'b0;
      ing_arb_hold_drop_valid <= 1'b0;
    end else begin
      ing_arb_hold_add_valid  <= arrive_credited;
      ing_arb_hold_drop_valid <= drop_credited;
    end
  end

  always @(posedge clk) begin
    if (arrive_credited) begin
      ing_arb_hold_add_requester <= arrive_src[VH_RQ_W-1:0];
      ing_arb_hold_add_qos <= req_in_flit[VH_REQ_QOS_LSB+:VH_QOS_W];
    end
    if (drop_credited) begin
      ing_arb_hold_drop_requester <= decode_src[VH_RQ_W-1:0];
      ing_arb_hold_drop_qos <= req_buf_flit[VH_REQ_QOS_LSB+:VH_QOS_W];
    end
  end

  // Response and data source and opcode checks
  wire [VH_RSP_OPC_W-1:0] rsp_opc = rsp_in_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
  wire [VH_NODE_W-1:0] rsp_src = rsp_in_flit[VH_RSP_SRC_LSB+:VH_NODE_W];
  wire rsp_node_ok = (rsp_src < REQUESTER_LIMIT);
  wire rsp_fenced = rsp_node_ok && fence_nodes[rsp_src[VH_RQ_W-1:0]];
  wire [VH_RESP_W-1:0] rsp_resp = rsp_in_flit[VH_RSP_RESP_LSB+:VH_RESP_W];
  wire rsp_is_ack = (rsp_opc == VH_RSP_COMP_ACK);
  wire rsp_is_snp = (rsp_opc == VH_RSP_SNP_RESP);
  wire rsp_opc_ok = rsp_is_snp || rsp_is_ack;
  // Only core requests expect a CompAck, so one from an I/O agent is a stray
  wire rsp_kind_ok = !(rsp_is_ack && (rsp_src >= IO_BASE));
  // A SnpResp naming no defined state is dropped as a stray, so its job keeps waiting and the
  // tracker timeout leaves the core listed if no good answer follows
  wire rsp_resp_ok = !(rsp_is_snp && (rsp_resp > VH_ST_SD));
  wire rsp_good = rsp_node_ok && !rsp_fenced && rsp_opc_ok && rsp_kind_ok && rsp_resp_ok;
  wire [VH_EV_W-1:0] rsp_class = !rsp_node_ok ? VH_EV_BAD_NODE : rsp_fenced ? VH_EV_FENCED :
      !rsp_opc_ok ? VH_EV_UNKNOWN_OPC : !rsp_kind_ok ? VH_EV_ACK_STRAY : VH_EV_RSP_STRAY;

  wire [VH_DAT_OPC_W-1:0] dat_opc = dat_in_flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W];
  wire [VH_NODE_W-1:0] dat_src = dat_in_flit[VH_DAT_SRC_LSB+:VH_NODE_W];
  wire dat_node_ok = (dat_src < REQUESTER_LIMIT);
  wire dat_fenced = dat_node_ok && fence_nodes[dat_src[VH_RQ_W-1:0]];
  wire dat_is_snp = (dat_opc == VH_DAT_SNP_DATA);
  wire dat_opc_ok = (dat_opc == VH_DAT_WR_DATA) || dat_is_snp;
  // Only cores are snooped, so SnpData from an I/O agent is a stray
  wire dat_kind_ok = !(dat_is_snp && (dat_src >= IO_BASE));
  wire dat_good = dat_node_ok && !dat_fenced && dat_opc_ok && dat_kind_ok;
  wire [VH_EV_W-1:0] dat_class = !dat_node_ok ? VH_EV_BAD_NODE : dat_fenced ? VH_EV_FENCED :
      !dat_opc_ok ? VH_EV_UNKNOWN_OPC : VH_EV_DAT_STRAY;

  wire rsp_pass = rsp_accept && rsp_good;
  wire dat_pass = dat_accept && dat_good;

  // Response and data pass-through
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_rsp_valid <= 1'b0;
      ing_dat_valid <= 1'b0;
    end else begin
      ing_rsp_valid <= rsp_pass;
      ing_dat_valid <= dat_pass;
    end
  end

  always @(posedge clk) begin
    if (rsp_pass) ing_rsp_flit <= rsp_in_flit;
    if (dat_pass) ing_dat_flit <= dat_in_flit;
  end

  // Event candidates
  wire ev_req_dec = req_pop && !decode_good;
  wire ev_req_no_credit = req_in_valid && !req_accept;
  wire ev_snp_no_credit = snp_in_valid && !snp_accept;
  wire ev_rsp_no_credit = rsp_in_valid && !rsp_accept;
  wire ev_dat_no_credit = dat_in_valid && !dat_accept;
  wire ev_rsp_bad = rsp_accept && !rsp_good;
  wire ev_dat_bad = dat_accept && !dat_good;

  wire [VH_EV_W-1:0] ev_req_class = decode_drop ? VH_EV_BAD_NODE : decode_class;

  wire [VH_PA_W-1:0] snp_in_addr = {snp_in_flit[VH_SNP_LINE_LSB+:VH_LINE_W], {VH_LINE_LSB{1'b0}}};
  wire [VH_HTID_W-1:0] rsp_htid = rsp_in_flit[VH_RSP_HTID_LSB+:VH_HTID_W];
  wire [VH_HTID_W-1:0] dat_htid = dat_in_flit[VH_DAT_HTID_LSB+:VH_HTID_W];

  // Data hint for the tracker timeout
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ing_dat_hint_valid <= 1'b0;
    else ing_dat_hint_valid <= dat_pass && !dat_htid[VH_HTID_BI_BIT];
  end

  always @(posedge clk) begin
    if (dat_pass) ing_dat_hint_trk <= dat_htid[VH_TRK_W-1:0];
  end

  // Channel records carry the txnid of a request and the low htid bits of the other channels
  function [VH_EV_INFO_W-1:0] ev_info_of;
    input [1:0] channel;
    input [4:0] opc;
    input [7:0] id;
    begin
      ev_info_of = {channel, 1'b0, opc, id};
    end
  endfunction

  wire [VH_EV_INFO_W-1:0] snp_info = ev_info_of(
      CHANNEL_SNP,
      {
        1'b0, snp_in_flit[VH_SNP_OPC_LSB+:VH_SNP_OPC_W]
      },
      snp_in_flit[VH_SNP_HTID_LSB+:8]
  );
  wire [VH_EV_INFO_W-1:0] rsp_channel_info = ev_info_of(
      CHANNEL_RSP, {1'b0, rsp_opc}, rsp_htid[7:0]
  );
  wire [VH_EV_INFO_W-1:0] dat_channel_info = ev_info_of(
      CHANNEL_DAT, {2'b00, dat_opc}, dat_htid[7:0]
  );
  wire [VH_EV_INFO_W-1:0] rsp_bad_info = (rsp_class == VH_EV_ACK_STRAY) ?
      {{(VH_EV_INFO_W - VH_HTID_W) {1'b0}}, rsp_htid} :
      (rsp_class == VH_EV_RSP_STRAY) ? {3'b000, rsp_resp, 1'b0, rsp_htid} : rsp_channel_info;
  wire [VH_EV_INFO_W-1:0] dat_bad_info = (dat_class == VH_EV_DAT_STRAY) ?
      {dat_opc, dat_in_flit[VH_DAT_BEAT_BIT], 3'b000, dat_htid} : dat_channel_info;

  // Event log candidate, one per cycle; the decoded request goes first
  reg ev_valid_next;
  reg [VH_EV_W-1:0] ev_class_next;
  reg [VH_PA_W-1:0] ev_addr_next;
  reg [VH_NODE_W-1:0] ev_node_next;
  reg [VH_EV_INFO_W-1:0] ev_info_next;
  always @* begin
    ev_valid_next = 1'b1;
    ev_class_next = VH_EV_NO_CREDIT;
    ev_addr_next  = {VH_PA_W{1'b0}};
    ev_node_next  = {VH_NODE_W{1'b0}};
    ev_info_next  = {VH_EV_INFO_W{1'b0}};
    if (ev_req_dec) begin
      ev_class_next = ev_req_class;
      ev_addr_next  = decode_addr;
      ev_node_next  = decode_src;
      ev_info_next  = ev_info_of(CHANNEL_REQ, decode_opc, decode_txnid);
    end else if (ev_req_no_credit) begin
      ev_addr_next = req_in_flit[VH_REQ_ADDR_LSB+:VH_PA_W];
      ev_node_next = req_in_flit[VH_REQ_SRC_LSB+:VH_NODE_W];
      ev_info_next = ev_info_of(
        CHANNEL_REQ,
        req_in_flit[VH_REQ_OPC_LSB+:VH_REQ_OPC_W],
        req_in_flit[VH_REQ_TXN_LSB+:VH_TXN_W]
      );
    end else if (ev_snp_no_credit) begin
      ev_addr_next = snp_in_addr;
      ev_node_next = snp_in_flit[VH_SNP_SRC_LSB+:VH_NODE_W];
      ev_info_next = snp_info;
    end else if (ev_rsp_no_credit) begin
      ev_node_next = rsp_src;
      ev_info_next = rsp_channel_info;
    end else if (ev_dat_no_credit) begin
      ev_node_next = dat_src;
      ev_info_next = dat_channel_info;
    end else if (ev_rsp_bad) begin
      ev_class_next = rsp_class;
      ev_node_next  = rsp_src;
      ev_info_next  = rsp_bad_info;
    end else if (ev_dat_bad) begin
      ev_class_next = dat_class;
      ev_node_next  = dat_src;
      ev_info_next  = dat_bad_info;
    end else if (snp_accept) begin
      ev_class_next = VH_EV_SNP_IN;
      ev_addr_next  = snp_in_addr;
      ev_node_next  = snp_in_flit[VH_SNP_SRC_LSB+:VH_NODE_W];
      ev_info_next  = snp_info;
    end else begin
      ev_valid_next = 1'b0;
    end
  end

  // Events per class this cycle. NO_CREDIT can come from all four channels at once, and
  // UNKNOWN_OPC, BAD_NODE and FENCED from REQ, RSP and DAT.
  localparam SHARED_N = 4;
  localparam ADD_W = 3;
  localparam [SHARED_N*VH_EV_W-1:0] SHARED_CLASS = {
    VH_EV_FENCED, VH_EV_BAD_NODE, VH_EV_UNKNOWN_OPC, VH_EV_NO_CREDIT
  };

  function [ADD_W-1:0] count_of_four;
    input a;
    input b;
    input c;
    input d;
    begin
      count_of_four = {2'b00, a} + {2'b00, b} + {2'b00, c} + {2'b00, d};
    end
  endfunction

  wire [SHARED_N*ADD_W-1:0] shared_add;
  assign shared_add[0+:ADD_W] = count_of_four(
      ev_req_no_credit, ev_snp_no_credit, ev_rsp_no_credit, ev_dat_no_credit
  );
  assign shared_add[ADD_W+:ADD_W] = count_of_four(
      ev_req_dec && (ev_req_class == VH_EV_UNKNOWN_OPC),
      ev_rsp_bad && (rsp_class == VH_EV_UNKNOWN_OPC),
      ev_dat_bad && (dat_class == VH_EV_UNKNOWN_OPC),
      1'b0
  );
  assign shared_add[2*ADD_W+:ADD_W] = count_of_four(
      ev_req_dec && (ev_req_class == VH_EV_BAD_NODE),
      ev_rsp_bad && (rsp_class == VH_EV_BAD_NODE),
      ev_dat_bad && (dat_class == VH_EV_BAD_NODE),
      1'b0
  );
  assign shared_add[3*ADD_W+:ADD_W] = count_of_four(
      ev_req_dec && (ev_req_class == VH_EV_FENCED),
      ev_rsp_bad && (rsp_class == VH_EV_FENCED),
      ev_dat_bad && (dat_class == VH_EV_FENCED),
      1'b0
  );

  // The count port carries one pulse per class and cycle, so the extra events of a shared
  // class wait in a backlog and are counted in the following cycles. At 16 bits a backlog
  // only saturates after about 21,800 cycles of three extra events in every cycle.
  localparam BACKLOG_W = 16;
  wire [SHARED_N-1:0] shared_pulse;

  genvar g;
  generate
    for (g = 0; g < SHARED_N; g = g + 1) begin : g_shared
      reg [BACKLOG_W-1:0] backlog;
      wire [BACKLOG_W:0] total = {1'b0, backlog} +
          {{(BACKLOG_W + 1 - ADD_W) {1'b0}}, shared_add[g*ADD_W+:ADD_W]};
      wire pulse = (total != {(BACKLOG_W + 1) {1'b0}});
      wire [BACKLOG_W:0] left = total - {{BACKLOG_W{1'b0}}, pulse};

      assign shared_pulse[g] = pulse;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) backlog <= {BACKLOG_W{1'b0}};
        else if (left[BACKLOG_W]) backlog <= {BACKLOG_W{1'b1}};
        else backlog <= left[BACKLOG_W-1:0];
      end
    end
  endgenerate

  reg [VH_EV_N-1:0] ev_count_next;
  integer k;
  always @* begin
    ev_count_next = {VH_EV_N{1'b0}};
    if (ev_req_dec) ev_count_next[ev_req_class] = 1'b1;
    if (ev_rsp_bad) ev_count_next[rsp_class] = 1'b1;
    if (ev_dat_bad) ev_count_next[dat_class] = 1'b1;
    if (snp_accept) ev_count_next[VH_EV_SNP_IN] = 1'b1;
    for (k = 0; k < SHARED_N; k = k + 1)
    ev_count_next[SHARED_CLASS[k*VH_EV_W+:VH_EV_W]] = shared_pulse[k];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ev_valid <= 1'b0;
      ing_ev_cnt   <= {VH_EV_N{1'b0}};
    end else begin
      ing_ev_valid <= ev_valid_next;
      ing_ev_cnt   <= ev_count_next;
    end
  end

  always @(posedge clk) begin
    if (ev_valid_next) begin
      ing_ev_class <= ev_class_next;
      ing_ev_addr  <= ev_addr_next;
      ing_ev_node  <= ev_node_next;
      ing_ev_info  <= ev_info_next;
    end
  end

endmodule
