// Atomic ALU testbench: line buffers, ALU and completion generator together
module tb_amo;

  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [6:0] HOME_ID = 7'd77;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n;

  // Stimulus
  logic ing_dat_valid;
  logic [VH_DAT_W-1:0] ing_dat_flit;
  logic trk_dbuf_arm_valid;
  logic [5:0] trk_dbuf_arm_trk;
  logic [1:0] trk_dbuf_arm_gen;
  logic [1:0] trk_dbuf_arm_kind;
  logic trk_dbuf_clr_valid;
  logic [5:0] trk_dbuf_clr_trk;
  logic lld_rtn_valid;
  logic [1:0] lld_rtn_dst;
  logic [6:0] lld_rtn_idx;
  logic lld_rtn_beat;
  logic lld_rtn_last;
  logic [255:0] lld_rtn_data;
  logic [3:0] lld_rtn_poison;
  logic dir_p4_mem_rd_valid;
  logic [5:0] dir_p4_mem_rd_trk;
  logic mem_rtn_valid;
  logic [1:0] mem_rtn_dst;
  logic [5:0] mem_rtn_trk;
  logic mem_rtn_beat;
  logic mem_rtn_last;
  logic [255:0] mem_rtn_data;
  logic [3:0] mem_rtn_poison;
  logic mem_dbuf_rd_valid;
  logic [6:0] mem_dbuf_rd_buf;
  logic mem_dbuf_rd_beat;
  logic trk_amo_valid;
  logic [5:0] trk_amo_trk;
  logic [4:0] trk_amo_opc;
  logic [2:0] trk_amo_size;
  logic [5:0] trk_amo_offset;
  logic trk_cmp_hdr_valid;
  logic [5:0] trk_cmp_hdr_trk;
  logic [6:0] trk_cmp_hdr_tgt;
  logic [7:0] trk_cmp_hdr_txnid;
  logic [8:0] trk_cmp_hdr_htid;
  logic [2:0] trk_cmp_hdr_resp;
  logic [1:0] trk_cmp_hdr_err;
  logic trk_cmp_dat_valid;
  logic [5:0] trk_cmp_dat_trk;
  logic trk_cmp_dat_src;
  logic trk_cmp_dat_poison;
  logic egr_cmp_dat_ready;

  // Between the units
  wire dbuf_trk_done_valid;
  wire [5:0] dbuf_trk_done_trk;
  wire dbuf_trk_done_inval;
  wire dbuf_trk_done_pdirty;
  wire dbuf_trk_done_poison;
  wire dbuf_mem_rtn_ready;
  wire dbuf_mem_rd_ready;
  wire dbuf_mem_rd_rvalid;
  wire [255:0] dbuf_rd_data;
  wire [31:0] dbuf_rd_be;
  wire [3:0] dbuf_rd_poison;
  wire amo_trk_done_valid;
  wire [5:0] amo_trk_done_trk;
  wire amo_trk_done_poison;
  wire amo_trk_done_wrote;
  wire amo_dbuf_rd_valid;
  wire [5:0] amo_dbuf_rd_trk;
  wire amo_dbuf_rd_beat;
  wire dbuf_amo_rd_ready;
  wire dbuf_amo_rd_rvalid;
  wire [127:0] dbuf_amo_opnd_data;
  wire [1:0] dbuf_amo_opnd_poison;
  wire amo_dbuf_wr_valid;
  wire [5:0] amo_dbuf_wr_trk;
  wire amo_dbuf_wr_beat;
  wire [255:0] amo_dbuf_wr_data;
  wire [3:0] amo_dbuf_wr_poison;
  wire dbuf_amo_wr_ready;
  wire cmp_dbuf_rd_valid;
  wire [5:0] cmp_dbuf_rd_trk;
  wire cmp_dbuf_rd_beat;
  wire dbuf_cmp_rd_ready;
  wire dbuf_cmp_rd_rvalid;
  wire cmp_amo_rd_valid;
  wire [5:0] cmp_amo_rd_trk;
  wire amo_cmp_rd_rvalid;
  wire [63:0] amo_cmp_rd_data;
  wire amo_cmp_rd_poison;
  wire cmp_egr_dat_valid;
  wire [VH_DAT_W-1:0] cmp_egr_dat_flit;
  wire cmp_trk_dat_ready;
  wire cmp_trk_sent_valid;
  wire [5:0] cmp_trk_sent_trk;
  wire dbuf_ev_valid;
  wire [VH_EV_W-1:0] dbuf_ev_class;
  wire [VH_EV_N-1:0] dbuf_ev_cnt;

  // Unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire dbuf_sf_done_valid;
  wire [2:0] dbuf_sf_done_bi;
  wire dbuf_sf_done_pdirty;
  wire dbuf_lld_rd_ready;
  wire dbuf_lld_rd_rvalid;
  wire [VH_PA_W-1:0] dbuf_ev_addr;
  wire [VH_NODE_W-1:0] dbuf_ev_node;
  wire [VH_EV_INFO_W-1:0] dbuf_ev_info;
  wire cmp_egr_rsp_valid;
  wire [VH_RSP_W-1:0] cmp_egr_rsp_flit;
  wire cmp_ing_err_ready;
  wire cmp_arb_rsp_ready;
  wire cmp_trk_rsp_ready;
  wire cmp_lld_book_ready;
  wire cmp_mem_rtn_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vh_dbuf u_dbuf (
      .clk(clk),
      .rst_n(rst_n),
      .ing_dat_valid(ing_dat_valid),
      .ing_dat_flit(ing_dat_flit),
      .trk_dbuf_arm_valid(trk_dbuf_arm_valid),
      .trk_dbuf_arm_trk(trk_dbuf_arm_trk),
      .trk_dbuf_arm_gen(trk_dbuf_arm_gen),
      .trk_dbuf_arm_kind(trk_dbuf_arm_kind),
      .trk_dbuf_arm_node(7'd35),
      .trk_dbuf_clr_valid(trk_dbuf_clr_valid),
      .trk_dbuf_clr_trk(trk_dbuf_clr_trk),
      .sf_dbuf_arm_valid(1'b0),
      .sf_dbuf_arm_bi(3'd0),
      .sf_dbuf_arm_gen(2'd0),
      .sf_dbuf_arm_node(7'd0),
      .trk_dbuf_close_valid(1'b0),
      .trk_dbuf_close_trk(6'd0),
      .trk_dbuf_tmo_valid(1'b0),
      .trk_dbuf_tmo_trk(6'd0),
      .sf_dbuf_close_valid(1'b0),
      .sf_dbuf_close_bi(3'd0),
      .dir_p4_mem_rd_valid(dir_p4_mem_rd_valid),
      .dir_p4_mem_rd_trk(dir_p4_mem_rd_trk),
      .dir_p4_mem_rd_dst(VH_DST_BUF),
      .trk_mem_detach_valid(1'b0),
      .trk_mem_detach_trk(6'd0),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_last(lld_rtn_last),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .mem_rtn_valid(mem_rtn_valid),
      .mem_rtn_dst(mem_rtn_dst),
      .mem_rtn_trk(mem_rtn_trk),
      .mem_rtn_beat(mem_rtn_beat),
      .mem_rtn_last(mem_rtn_last),
      .mem_rtn_data(mem_rtn_data),
      .mem_rtn_poison(mem_rtn_poison),
      .lld_dbuf_rd_valid(1'b0),
      .lld_dbuf_rd_buf(7'd0),
      .lld_dbuf_rd_beat(1'b0),
      .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
      .mem_dbuf_rd_buf(mem_dbuf_rd_buf),
      .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
      .cmp_dbuf_rd_valid(cmp_dbuf_rd_valid),
      .cmp_dbuf_rd_trk(cmp_dbuf_rd_trk),
      .cmp_dbuf_rd_beat(cmp_dbuf_rd_beat),
      .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
      .amo_dbuf_rd_trk(amo_dbuf_rd_trk),
      .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
      .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
      .amo_dbuf_wr_trk(amo_dbuf_wr_trk),
      .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
      .amo_dbuf_wr_data(amo_dbuf_wr_data),
      .amo_dbuf_wr_poison(amo_dbuf_wr_poison),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .dbuf_trk_done_inval(dbuf_trk_done_inval),
      .dbuf_trk_done_pdirty(dbuf_trk_done_pdirty),
      .dbuf_trk_done_poison(dbuf_trk_done_poison),
      .dbuf_sf_done_valid(dbuf_sf_done_valid),
      .dbuf_sf_done_bi(dbuf_sf_done_bi),
      .dbuf_sf_done_pdirty(dbuf_sf_done_pdirty),
      .dbuf_mem_rtn_ready(dbuf_mem_rtn_ready),
      .dbuf_lld_rd_ready(dbuf_lld_rd_ready),
      .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
      .dbuf_cmp_rd_ready(dbuf_cmp_rd_ready),
      .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
      .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_be(dbuf_rd_be),
      .dbuf_rd_poison(dbuf_rd_poison),
      .dbuf_lld_rd_rvalid(dbuf_lld_rd_rvalid),
      .dbuf_mem_rd_rvalid(dbuf_mem_rd_rvalid),
      .dbuf_cmp_rd_rvalid(dbuf_cmp_rd_rvalid),
      .dbuf_amo_rd_rvalid(dbuf_amo_rd_rvalid),
      .dbuf_amo_opnd_data(dbuf_amo_opnd_data),
      .dbuf_amo_opnd_poison(dbuf_amo_opnd_poison),
      .dbuf_ev_valid(dbuf_ev_valid),
      .dbuf_ev_class(dbuf_ev_class),
      .dbuf_ev_addr(dbuf_ev_addr),
      .dbuf_ev_node(dbuf_ev_node),
      .dbuf_ev_info(dbuf_ev_info),
      .dbuf_ev_cnt(dbuf_ev_cnt)
  );

  vh_amo u_amo (
      .clk(clk),
      .rst_n(rst_n),
      .trk_amo_valid(trk_amo_valid),
      .trk_amo_trk(trk_amo_trk),
      .trk_amo_opc(trk_amo_opc),
      .trk_amo_size(trk_amo_size),
      .trk_amo_offset(trk_amo_offset),
      .amo_trk_done_valid(amo_trk_done_valid),
      .amo_trk_done_trk(amo_trk_done_trk),
      .amo_trk_done_poison(amo_trk_done_poison),
      .amo_trk_done_wrote(amo_trk_done_wrote),
      .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
      .amo_dbuf_rd_trk(amo_dbuf_rd_trk),
      .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
      .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
      .dbuf_amo_rd_rvalid(dbuf_amo_rd_rvalid),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_poison(dbuf_rd_poison),
      .dbuf_amo_opnd_data(dbuf_amo_opnd_data),
      .dbuf_amo_opnd_poison(dbuf_amo_opnd_poison),
      .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
      .amo_dbuf_wr_trk(amo_dbuf_wr_trk),
      .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
      .amo_dbuf_wr_data(amo_dbuf_wr_data),
      .amo_dbuf_wr_poison(amo_dbuf_wr_poison),
      .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
      .cmp_amo_rd_valid(cmp_amo_rd_valid),
      .cmp_amo_rd_trk(cmp_amo_rd_trk),
      .amo_cmp_rd_rvalid(amo_cmp_rd_rvalid),
      .amo_cmp_rd_data(amo_cmp_rd_data),
      .amo_cmp_rd_poison(amo_cmp_rd_poison)
  );

  vh_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .strap_node_id(HOME_ID),
      .ing_err_valid(1'b0),
      .ing_err_opc(5'd0),
      .ing_err_src(7'd0),
      .ing_err_txnid(8'd0),
      .arb_cmp_rsp_valid(1'b0),
      .arb_cmp_rsp_opc(4'd0),
      .arb_cmp_rsp_tgt(7'd0),
      .arb_cmp_rsp_txnid(8'd0),
      .arb_cmp_rsp_qos(2'd0),
      .trk_cmp_rsp_valid(1'b0),
      .trk_cmp_rsp_opc(4'd0),
      .trk_cmp_rsp_tgt(7'd0),
      .trk_cmp_rsp_txnid(8'd0),
      .trk_cmp_rsp_htid(9'd0),
      .trk_cmp_rsp_resp(3'd0),
      .trk_cmp_rsp_err(2'd0),
      .trk_cmp_hdr_valid(trk_cmp_hdr_valid),
      .trk_cmp_hdr_trk(trk_cmp_hdr_trk),
      .trk_cmp_hdr_tgt(trk_cmp_hdr_tgt),
      .trk_cmp_hdr_txnid(trk_cmp_hdr_txnid),
      .trk_cmp_hdr_htid(trk_cmp_hdr_htid),
      .trk_cmp_hdr_resp(trk_cmp_hdr_resp),
      .trk_cmp_hdr_err(trk_cmp_hdr_err),
      .trk_cmp_dat_valid(trk_cmp_dat_valid),
      .trk_cmp_dat_trk(trk_cmp_dat_trk),
      .trk_cmp_dat_src(trk_cmp_dat_src),
      .trk_cmp_dat_poison(trk_cmp_dat_poison),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_last(lld_rtn_last),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .lld_cmp_book_valid(1'b0),
      .lld_cmp_unbook_valid(1'b0),
      .mem_rtn_valid(mem_rtn_valid),
      .mem_rtn_dst(mem_rtn_dst),
      .mem_rtn_trk(mem_rtn_trk),
      .mem_rtn_beat(mem_rtn_beat),
      .mem_rtn_last(mem_rtn_last),
      .mem_rtn_data(mem_rtn_data),
      .mem_rtn_poison(mem_rtn_poison),
      .mem_cmp_rd_dirty_valid(1'b0),
      .mem_cmp_rd_dirty_trk(6'd0),
      .egr_cmp_rsp_ready(1'b1),
      .egr_cmp_dat_ready(egr_cmp_dat_ready),
      .dbuf_cmp_rd_ready(dbuf_cmp_rd_ready),
      .dbuf_cmp_rd_rvalid(dbuf_cmp_rd_rvalid),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_poison(dbuf_rd_poison),
      .amo_cmp_rd_rvalid(amo_cmp_rd_rvalid),
      .amo_cmp_rd_data(amo_cmp_rd_data),
      .amo_cmp_rd_poison(amo_cmp_rd_poison),
      .cmp_egr_rsp_valid(cmp_egr_rsp_valid),
      .cmp_egr_rsp_flit(cmp_egr_rsp_flit),
      .cmp_egr_dat_valid(cmp_egr_dat_valid),
      .cmp_egr_dat_flit(cmp_egr_dat_flit),
      .cmp_ing_err_ready(cmp_ing_err_ready),
      .cmp_arb_rsp_ready(cmp_arb_rsp_ready),
      .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
      .cmp_trk_dat_ready(cmp_trk_dat_ready),
      .cmp_lld_book_ready(cmp_lld_book_ready),
      .cmp_mem_rtn_ready(cmp_mem_rtn_ready),
      .cmp_trk_sent_valid(cmp_trk_sent_valid),
      .cmp_trk_sent_trk(cmp_trk_sent_trk),
      .cmp_dbuf_rd_valid(cmp_dbuf_rd_valid),
      .cmp_dbuf_rd_trk(cmp_dbuf_rd_trk),
      .cmp_dbuf_rd_beat(cmp_dbuf_rd_beat),
      .cmp_amo_rd_valid(cmp_amo_rd_valid),
      .cmp_amo_rd_trk(cmp_amo_rd_trk)
  );

  // Reference model of one atomic on a 64-bit chunk
  typedef struct {
    bit write;
    logic [63:0] chunk;
    logic [63:0] old;
  } amo_result_t;

  function automatic amo_result_t model_amo(input logic [4:0] opc, input bit wide,
                                            input logic [2:0] word_offset, input logic [63:0] chunk,
                                            input logic [63:0] operand, input logic [63:0] compare);
    amo_result_t res;
    longint signed sa, sb;
    logic [63:0] ua, ub, r;
    if (wide) begin
      ua = chunk;
      ub = operand;
      sa = signed'(chunk);
      sb = signed'(operand);
    end else begin
      ua = word_offset[2] ? {32'd0, chunk[63:32]} : {32'd0, chunk[31:0]};
      ub = {32'd0, operand[31:0]};
      sa = longint'(signed'(ua[31:0]));
      sb = longint'(signed'(ub[31:0]));
    end
    res.write = 1'b1;
    case (opc)
      VH_REQ_ATOM_ADD:  r = ua + ub;
      VH_REQ_ATOM_SWAP: r = ub;
      VH_REQ_ATOM_CAS: begin
        r = ub;
        res.write = wide ? (ua == compare) : (ua[31:0] == compare[31:0]);
      end
      VH_REQ_ATOM_SMIN: r = (sa < sb) ? ua : ub;
      VH_REQ_ATOM_SMAX: r = (sa > sb) ? ua : ub;
      VH_REQ_ATOM_UMIN: r = (ua < ub) ? ua : ub;
      VH_REQ_ATOM_UMAX: r = (ua > ub) ? ua : ub;
      default:          r = ua;
    endcase
    res.old = wide ? ua : {32'd0, ua[31:0]};
    if (wide) res.chunk = r;
    else if (word_offset[2]) res.chunk = {r[31:0], chunk[31:0]};
    else res.chunk = {chunk[63:32], r[31:0]};
    return res;
  endfunction

  // Monitors
  logic [VH_DAT_W-1:0] dat_seen[$];
  logic [259:0] rd_seen[$];
  int sent_count;
  int stray_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmp_egr_dat_valid && egr_cmp_dat_ready) dat_seen.push_back(cmp_egr_dat_flit);
      if (dbuf_mem_rd_rvalid) rd_seen.push_back({dbuf_rd_poison, dbuf_rd_data});
      if (cmp_trk_sent_valid) sent_count++;
      if (dbuf_ev_cnt[VH_EV_DAT_STRAY]) stray_count++;
      if (dbuf_ev_cnt[VH_EV_BUF_UE] || dbuf_ev_cnt[VH_EV_BUF_CE]) begin
        $display("TEST FAILED: unexpected buffer ECC event");
        $fatal(1);
      end
    end
  end

  // Random egress backpressure
  always @(negedge clk) egr_cmp_dat_ready <= ($urandom_range(0, 3) != 0);

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1);
  endtask

  task automatic idle_inputs();
    ing_dat_valid       = 1'b0;
    ing_dat_flit        = '0;
    trk_dbuf_arm_valid  = 1'b0;
    trk_dbuf_clr_valid  = 1'b0;
    lld_rtn_valid       = 1'b0;
    mem_rtn_valid       = 1'b0;
    dir_p4_mem_rd_valid = 1'b0;
    mem_dbuf_rd_valid   = 1'b0;
    trk_amo_valid       = 1'b0;
    trk_cmp_hdr_valid   = 1'b0;
    trk_cmp_dat_valid   = 1'b0;
  endtask

  // Fill a buffer line from the LLC or from memory
  task automatic fill_line(input int trk, input logic [511:0] line, input logic [7:0] poison,
                           input bit from_mem);
    if (from_mem) begin
      @(negedge clk);
      dir_p4_mem_rd_valid = 1'b1;
      dir_p4_mem_rd_trk   = trk[5:0];
      @(negedge clk);
      dir_p4_mem_rd_valid = 1'b0;
    end
    for (int beat = 0; beat < 2; beat++) begin
      @(negedge clk);
      if (from_mem) begin
        mem_rtn_valid  = 1'b1;
        mem_rtn_dst    = VH_DST_BUF;
        mem_rtn_trk    = trk[5:0];
        mem_rtn_beat   = beat[0];
        mem_rtn_last   = beat[0];
        mem_rtn_data   = line[beat*256+:256];
        mem_rtn_poison = poison[beat*4+:4];
        @(posedge clk);
        while (!dbuf_mem_rtn_ready) @(posedge clk);
        @(negedge clk);
        mem_rtn_valid = 1'b0;
      end else begin
        lld_rtn_valid  = 1'b1;
        lld_rtn_dst    = VH_DST_BUF;
        lld_rtn_idx    = {1'b0, trk[5:0]};
        lld_rtn_beat   = beat[0];
        lld_rtn_last   = beat[0];
        lld_rtn_data   = line[beat*256+:256];
        lld_rtn_poison = poison[beat*4+:4];
        @(negedge clk);
        lld_rtn_valid = 1'b0;
      end
    end
  endtask

  // Arm for the operand and send it
  task automatic send_operand(input int trk, input logic [1:0] gen, input logic [63:0] operand,
                              input logic [63:0] compare, input logic [1:0] opnd_poison);
    logic [VH_DAT_W-1:0] flit;
    @(negedge clk);
    trk_dbuf_clr_valid = 1'b1;
    trk_dbuf_clr_trk   = trk[5:0];
    @(negedge clk);
    trk_dbuf_clr_valid = 1'b0;
    trk_dbuf_arm_valid = 1'b1;
    trk_dbuf_arm_trk   = trk[5:0];
    trk_dbuf_arm_gen   = gen;
    trk_dbuf_arm_kind  = 2'd2;
    @(negedge clk);
    trk_dbuf_arm_valid = 1'b0;
    flit = '0;
    flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W] = VH_DAT_WR_DATA;
    flit[VH_DAT_SRC_LSB+:7] = 7'd35;
    flit[VH_DAT_HTID_LSB+:9] = {1'b0, gen, trk[5:0]};
    flit[VH_DAT_BEAT_BIT] = 1'b0;
    flit[VH_DAT_BE_LSB+:32] = '1;
    flit[VH_DAT_PSN_LSB+:4] = {2'b00, opnd_poison};
    flit[VH_DAT_DATA_LSB+:256] = {$urandom(), $urandom(), $urandom(), $urandom(), compare, operand};
    ing_dat_valid = 1'b1;
    ing_dat_flit = flit;
    @(negedge clk);
    ing_dat_valid = 1'b0;
  endtask

  task automatic wait_buf_done(input int trk);
    int guard = 0;
    while (!(dbuf_trk_done_valid && dbuf_trk_done_trk == trk[5:0])) begin
      @(posedge clk);
      if (++guard > 50) fail("no buffer done");
    end
  endtask

  task automatic read_beat(input int trk, input int beat, output logic [255:0] data,
                           output logic [3:0] poison);
    int guard = 0;
    @(negedge clk);
    mem_dbuf_rd_valid = 1'b1;
    mem_dbuf_rd_buf   = {1'b0, trk[5:0]};
    mem_dbuf_rd_beat  = beat[0];
    @(posedge clk);
    while (!dbuf_mem_rd_ready) @(posedge clk);
    @(negedge clk);
    mem_dbuf_rd_valid = 1'b0;
    while (rd_seen.size() == 0) begin
      @(posedge clk);
      if (++guard > 10) fail("no buffer read data");
    end
    {poison, data} = rd_seen.pop_front();
  endtask

  // One atomic case: the line, the operation and what the model expects of it
  typedef struct {
    int trk;
    logic [4:0] opc;
    bit wide;
    logic [5:0] offset;
    logic [1:0] gen;
    logic [511:0] line;
    logic [7:0] poison;
    bit tgt_poison;
    bit opnd_poison;
    amo_result_t exp;
    bit exp_write;
  } amo_case_t;

  // Operand into the buffer and the line filled, ready for the ALU
  task automatic prepare_case(input int trk, input logic [4:0] opc, input bit wide,
                              input logic [5:0] offset, input logic [63:0] old_value,
                              input logic [63:0] operand, input logic [63:0] compare,
                              input bit tgt_poison, input bit opnd_poison, output amo_case_t cs);
    logic [63:0] chunk;
    int tgt_chunk;
    cs.trk = trk;
    cs.opc = opc;
    cs.wide = wide;
    cs.offset = offset;
    cs.tgt_poison = tgt_poison;
    cs.opnd_poison = opnd_poison;
    cs.gen = 2'($urandom());
    for (int w = 0; w < 16; w++) cs.line[w*32+:32] = $urandom();
    cs.poison = 8'($urandom()) & 8'($urandom());
    tgt_chunk = int'(offset[5:3]);
    chunk = cs.line[tgt_chunk*64+:64];
    if (wide) chunk = old_value;
    else if (offset[2]) chunk[63:32] = old_value[31:0];
    else chunk[31:0] = old_value[31:0];
    cs.line[tgt_chunk*64+:64] = chunk;
    cs.poison[tgt_chunk] = tgt_poison;

    cs.exp = model_amo(opc, wide, offset[2:0], chunk, operand, compare);
    cs.exp_write = cs.exp.write && !tgt_poison;

    send_operand(trk, cs.gen, operand, compare, {1'b0, opnd_poison});
    wait_buf_done(trk);
    fill_line(trk, cs.line, cs.poison, $urandom_range(0, 1) == 1);
  endtask

  // Post the operation for the edge after the next one
  task automatic post_case(input amo_case_t cs);
    @(negedge clk);
    trk_amo_valid  = 1'b1;
    trk_amo_trk    = cs.trk[5:0];
    trk_amo_opc    = cs.opc;
    trk_amo_size   = cs.wide ? 3'd3 : 3'd2;
    trk_amo_offset = cs.offset;
  endtask

  // Old value through the completion generator, then the line left in the buffer
  task automatic check_case(input amo_case_t cs);
    logic [VH_DAT_W-1:0] flit;
    logic [255:0] beat_data;
    logic [3:0] beat_poison;
    int trk;
    int guard;
    trk = cs.trk;
    @(negedge clk);
    trk_cmp_hdr_valid = 1'b1;
    trk_cmp_hdr_trk   = trk[5:0];
    trk_cmp_hdr_tgt   = 7'd33;
    trk_cmp_hdr_txnid = 8'(trk + 5);
    trk_cmp_hdr_htid  = {1'b0, cs.gen, trk[5:0]};
    trk_cmp_hdr_resp  = VH_ST_I;
    trk_cmp_hdr_err   = VH_ERR_OK;
    @(negedge clk);
    trk_cmp_hdr_valid  = 1'b0;
    trk_cmp_dat_valid  = 1'b1;
    trk_cmp_dat_trk    = trk[5:0];
    trk_cmp_dat_src    = 1'b1;
    trk_cmp_dat_poison = 1'b0;
    @(posedge clk);
    while (!cmp_trk_dat_ready) @(posedge clk);
    @(negedge clk);
    trk_cmp_dat_valid = 1'b0;
    guard = 0;
    while (dat_seen.size() == 0) begin
      @(posedge clk);
      if (++guard > 60) fail("no CompData");
    end
    flit = dat_seen.pop_front();
    if (flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W] !== VH_DAT_COMP_DATA) fail("CompData opcode");
    if (flit[VH_DAT_SRC_LSB+:7] !== HOME_ID) fail("CompData source");
    if (flit[VH_DAT_TGT_LSB+:7] !== 7'd33) fail("CompData target");
    if (flit[VH_DAT_TXN_LSB+:8] !== 8'(trk + 5)) fail("CompData txnid");
    if (flit[VH_DAT_HTID_LSB+:9] !== {1'b0, cs.gen, trk[5:0]}) fail("CompData htid");
    if (flit[VH_DAT_RESP_LSB+:3] !== VH_ST_I) fail("CompData resp");
    if (flit[VH_DAT_BEAT_BIT] !== 1'b0) fail("CompData beat");
    if (flit[VH_DAT_DATA_LSB+:256] !== {192'd0, cs.exp.old}) begin
      $display("trk %0d opc %h wide %0d offset %0d: got %h want %h", trk, cs.opc, cs.wide,
               cs.offset, flit[VH_DAT_DATA_LSB+:64], cs.exp.old);
      fail("CompData old value");
    end
    if (flit[VH_DAT_PSN_LSB+:4] !== {3'd0, cs.tgt_poison}) fail("CompData poison");

    for (int beat = 0; beat < 2; beat++) begin
      logic [255:0] want_data;
      logic [  3:0] want_poison;
      want_data   = cs.line[beat*256+:256];
      want_poison = cs.poison[beat*4+:4];
      if (cs.exp_write && cs.offset[5] == beat[0]) begin
        want_data[cs.offset[4:3]*64+:64] = cs.exp.chunk;
        want_poison[cs.offset[4:3]] = cs.opnd_poison;
      end
      read_beat(trk, beat, beat_data, beat_poison);
      if (beat_data !== want_data || beat_poison !== want_poison) begin
        $display("trk %0d opc %h wide %0d offset %0d beat %0d: got %h/%h want %h/%h", trk, cs.opc,
                 cs.wide, cs.offset, beat, beat_data, beat_poison, want_data, want_poison);
        fail("buffer line after the atomic");
      end
    end
  endtask

  // Cycles from a lone operation's post to its done
  localparam int LONE_LATENCY = 4;

  // One atomic from operand to CompData, checked against the model
  task automatic run_case(input int trk, input logic [4:0] opc, input bit wide,
                          input logic [5:0] offset, input logic [63:0] old_value,
                          input logic [63:0] operand, input logic [63:0] compare,
                          input bit tgt_poison, input bit opnd_poison);
    amo_case_t cs;
    int guard;
    prepare_case(trk, opc, wide, offset, old_value, operand, compare, tgt_poison, opnd_poison, cs);
    post_case(cs);
    @(negedge clk);
    trk_amo_valid = 1'b0;
    guard = 0;
    while (!(amo_trk_done_valid && amo_trk_done_trk == trk[5:0])) begin
      @(posedge clk);
      if (++guard > 60) fail("no ALU done");
    end
    // Atomics on one line run one after another, so the contention target rests on this
    if (guard > LONE_LATENCY)
      fail($sformatf("a lone operation took %0d cycles from post to done", guard));
    if (amo_trk_done_poison !== cs.tgt_poison) fail("ALU done poison");
    if (amo_trk_done_wrote !== cs.exp_write) fail("ALU done wrote");
    check_case(cs);
  endtask

  // Traffic from other writers and readers on buffers 48 to 63, which the cases never use.
  // LLC and memory fills in one cycle take both write halves, so the ALU write waits, and
  // memory reads compete with the ALU for the read port.
  bit bp_on = 1'b0;
  bit mem_rtn_taken;
  bit mem_rd_taken;
  bit noise_valid = 1'b0;
  logic [5:0] noise_trk;
  int bp_reads;

  always @(posedge clk) begin
    mem_rtn_taken <= mem_rtn_valid && dbuf_mem_rtn_ready;
    mem_rd_taken  <= mem_dbuf_rd_valid && dbuf_mem_rd_ready;
  end

  always @(negedge clk) begin
    if (bp_on) begin
      lld_rtn_valid  = ($urandom_range(0, 99) < 60);
      lld_rtn_dst    = VH_DST_BUF;
      lld_rtn_idx    = 7'($urandom_range(48, 63));
      lld_rtn_beat   = 1'($urandom());
      lld_rtn_last   = lld_rtn_beat;
      lld_rtn_data   = {8{$urandom()}};
      lld_rtn_poison = 4'd0;
      // Each memory beat is issued as a read a cycle ahead, so that the buffer takes it
      dir_p4_mem_rd_valid = 1'b0;
      if (!mem_rtn_valid || mem_rtn_taken) begin
        mem_rtn_valid       = noise_valid;
        mem_rtn_dst         = VH_DST_BUF;
        mem_rtn_trk         = noise_trk;
        noise_valid         = ($urandom_range(0, 99) < 60);
        noise_trk           = 6'($urandom_range(48, 63));
        dir_p4_mem_rd_valid = noise_valid;
        dir_p4_mem_rd_trk   = noise_trk;
        mem_rtn_beat        = 1'($urandom());
        mem_rtn_last        = mem_rtn_beat;
        mem_rtn_data        = {8{$urandom()}};
        mem_rtn_poison      = 4'd0;
      end
      if (mem_rd_taken) bp_reads++;
      if (!mem_dbuf_rd_valid || mem_rd_taken) begin
        mem_dbuf_rd_valid = ($urandom_range(0, 99) < 40);
        mem_dbuf_rd_buf   = 7'($urandom_range(48, 63));
        mem_dbuf_rd_beat  = 1'($urandom());
      end
    end
  end

  int replays;
  int wr_waits;
  always @(posedge clk) begin
    if (rst_n && u_amo.replay) replays++;
    if (rst_n && amo_dbuf_wr_valid && !dbuf_amo_wr_ready) wr_waits++;
  end

  // Operations on n different trackers and lines posted on consecutive cycles. Each done is
  // checked against the model, then each old value and line. Without backpressure the ALU
  // must start one operation per cycle.
  task automatic test_back_to_back(input int n, input bit bp);
    amo_case_t cs[$];
    int done_seen[64];
    int guard;
    int ndone;
    longint t_post;
    longint t_last;
    longint cyc;
    for (int i = 0; i < n; i++) begin
      amo_case_t one;
      int o;
      bit w;
      logic [63:0] a, b, c;
      logic [5:0] offset;
      o = $urandom_range(0, 6);
      w = $urandom_range(0, 1) == 1;
      a = {$urandom(), $urandom()};
      b = {$urandom(), $urandom()};
      c = ($urandom_range(0, 1) == 1) ? a : {$urandom(), $urandom()};
      offset = w ? 6'($urandom_range(0, 7) * 8) : 6'($urandom_range(0, 15) * 4);
      prepare_case(i, ops[o], w, offset, a, b, c, $urandom_range(0, 9) == 0, $urandom_range(0, 9
                   ) == 0, one);
      cs.push_back(one);
      done_seen[i] = 0;
    end
    replays  = 0;
    wr_waits = 0;
    bp_reads = 0;
    bp_on    = bp;
    repeat (3) @(negedge clk);

    cyc = 0;
    t_post = -1;
    t_last = 0;
    ndone = 0;
    fork
      begin
        foreach (cs[i]) post_case(cs[i]);
        @(negedge clk);
        trk_amo_valid = 1'b0;
      end
      begin
        guard = 0;
        while (ndone < n) begin
          @(posedge clk);
          cyc++;
          if (trk_amo_valid && t_post < 0) t_post = cyc;
          if (amo_trk_done_valid) begin
            int t = amo_trk_done_trk;
            if (t >= n) fail($sformatf("done for tracker %0d, which posted nothing", t));
            else begin
              if (done_seen[t]++ != 0) fail($sformatf("second done for tracker %0d", t));
              if (amo_trk_done_poison !== cs[t].tgt_poison) fail("ALU done poison");
              if (amo_trk_done_wrote !== cs[t].exp_write) fail("ALU done wrote");
            end
            ndone++;
            t_last = cyc;
          end
          if (++guard > 40 * n + 200) fail("back-to-back operations never all done");
        end
      end
    join

    bp_on = 1'b0;
    @(negedge clk);
    lld_rtn_valid = 1'b0;
    dir_p4_mem_rd_valid = 1'b0;
    noise_valid = 1'b0;
    mem_dbuf_rd_valid = 1'b0;
    while (mem_rtn_valid && !mem_rtn_taken) @(negedge clk);
    mem_rtn_valid = 1'b0;
    repeat (8) @(negedge clk);
    rd_seen.delete();

    $display(
        "back to back, %0d operations, backpressure %0d: first post to last done %0d cycles, %0d replays, %0d write waits, %0d competing reads",
        n, bp, t_last - t_post + 1, replays, wr_waits, bp_reads);
    if (!bp && t_last - t_post + 1 > n + 10)
      fail($sformatf("%0d operations took %0d cycles", n, t_last - t_post + 1));
    if (bp && (replays == 0 || wr_waits == 0 || bp_reads == 0))
      fail("backpressure did not reach the ALU");
    foreach (cs[i]) check_case(cs[i]);
    cases += n;
  endtask

  // Boundary values
  logic [63:0] edges64[8] = '{
      64'h0,
      64'h1,
      64'h7fff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'h8000_0000_0000_0001,
      64'hffff_ffff_ffff_ffff,
      64'hffff_ffff_ffff_fffe,
      64'h0000_0000_8000_0000
  };
  logic [63:0] edges32[8] = '{
      64'h0,
      64'h1,
      64'h7fff_ffff,
      64'h8000_0000,
      64'h8000_0001,
      64'hffff_ffff,
      64'hffff_fffe,
      64'h0000_ffff
  };
  logic [4:0] ops[7] = '{
      VH_REQ_ATOM_ADD,
      VH_REQ_ATOM_SWAP,
      VH_REQ_ATOM_CAS,
      VH_REQ_ATOM_SMIN,
      VH_REQ_ATOM_SMAX,
      VH_REQ_ATOM_UMIN,
      VH_REQ_ATOM_UMAX
  };

  int cases;

  initial begin
    logic [63:0] a, b, c, junk;
    logic [5:0] offset;
    int trk;
    rst_n = 1'b0;
    idle_inputs();
    cases = 0;
    trk   = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Every op and size over every pair of boundary values
    for (int o = 0; o < 7; o++) begin
      for (int wi = 0; wi < 2; wi++) begin
        bit w;
        w = (wi == 1);
        for (int i = 0; i < 8; i++) begin
          for (int j = 0; j < 8; j++) begin
            junk = {$urandom(), $urandom()};
            a = w ? edges64[i] : (edges32[i] | {junk[63:32], 32'd0});
            b = w ? edges64[j] : (edges32[j] | {junk[31:0], 32'd0});
            c = ((i + j) % 2 == 0) ? a : b;
            if (!w) c = {junk[47:16], c[31:0]};
            offset = w ? 6'((cases % 8) * 8) : 6'((cases % 16) * 4);
            run_case(trk, ops[o], w, offset, a, b, c, 1'b0, 1'b0);
            trk = (trk + 1) % 64;
            cases++;
          end
        end
      end
    end

    // Every alignment with random values, CAS hits and misses
    for (int o = 0; o < 7; o++) begin
      for (int wi = 0; wi < 2; wi++) begin
        bit w;
        w = (wi == 1);
        for (int s = 0; s < (w ? 8 : 16); s++) begin
          a = {$urandom(), $urandom()};
          b = {$urandom(), $urandom()};
          c = (s % 2 == 0) ? (w ? a : {32'($urandom()), a[31:0]}) : {$urandom(), $urandom()};
          offset = w ? 6'(s * 8) : 6'(s * 4);
          run_case(trk, ops[o], w, offset, a, b, c, 1'b0, 1'b0);
          trk = (trk + 1) % 64;
          cases++;
        end
      end
    end

    // Poisoned targets and poisoned operands
    for (int o = 0; o < 7; o++) begin
      for (int wi = 0; wi < 2; wi++) begin
        bit w;
        w = (wi == 1);
        for (int s = 0; s < 4; s++) begin
          a = {$urandom(), $urandom()};
          b = {$urandom(), $urandom()};
          offset = w ? 6'($urandom_range(0, 7) * 8) : 6'($urandom_range(0, 15) * 4);
          run_case(trk, ops[o], w, offset, a, b, a, s < 2, s >= 2);
          trk = (trk + 1) % 64;
          cases++;
        end
      end
    end

    // Many operations in flight at once
    test_back_to_back(40, 1'b0);
    test_back_to_back(40, 1'b1);
    test_back_to_back(24, 1'b1);

    if (sent_count != cases) fail("CompData sent count");
    if (stray_count != 0) fail("stray data logged");
    $display("%0d atomic cases", cases);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #5ms;
    fail("timeout");
  end

endmodule
