// Mesh port unit testbench: ingress credits, request filter and pass-through channels, and
// egress credit counters
module tb_ing;

  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_func.vh"

  localparam logic [6:0] NODE_ID = 7'd72;
  localparam logic [4:0] SLICE = 5'd13;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic req_in_valid, snp_in_valid, rsp_in_valid, dat_in_valid;
  logic [VH_REQ_W-1:0] req_in_flit;
  logic [VH_SNP_W-1:0] snp_in_flit;
  logic [VH_RSP_W-1:0] rsp_in_flit;
  logic [VH_DAT_W-1:0] dat_in_flit;
  wire req_in_crd, snp_in_crd, rsp_in_crd, dat_in_crd;
  logic dir_init_done;
  logic [39:0] fence_nodes = '0;
  logic arb_ing_req_ready;
  logic cmp_ing_err_ready;
  wire ing_req_valid;
  wire [VH_REQ_W-1:0] ing_req_flit;
  wire ing_err_valid;
  wire [4:0] ing_err_opc;
  wire [6:0] ing_err_src;
  wire [7:0] ing_err_txnid;
  wire ing_rsp_valid;
  wire [VH_RSP_W-1:0] ing_rsp_flit;
  wire ing_dat_valid;
  wire [VH_DAT_W-1:0] ing_dat_flit;
  wire ing_ev_valid;
  wire [VH_EV_W-1:0] ing_ev_class;
  wire [VH_PA_W-1:0] ing_ev_addr;
  wire [VH_NODE_W-1:0] ing_ev_node;
  wire [VH_EV_INFO_W-1:0] ing_ev_info;
  wire [VH_EV_N-1:0] ing_ev_cnt;

  vh_ing dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_node_id(NODE_ID),
      .strap_slice_idx(SLICE),
      .req_in_valid(req_in_valid),
      .req_in_flit(req_in_flit),
      .req_in_crd(req_in_crd),
      .snp_in_valid(snp_in_valid),
      .snp_in_flit(snp_in_flit),
      .snp_in_crd(snp_in_crd),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_flit(rsp_in_flit),
      .rsp_in_crd(rsp_in_crd),
      .dat_in_valid(dat_in_valid),
      .dat_in_flit(dat_in_flit),
      .dat_in_crd(dat_in_crd),
      .dir_init_done(dir_init_done),
      .fence_nodes(fence_nodes),
      .arb_ing_req_ready(arb_ing_req_ready),
      .cmp_ing_err_ready(cmp_ing_err_ready),
      .ing_req_valid(ing_req_valid),
      .ing_req_flit(ing_req_flit),
      .ing_err_valid(ing_err_valid),
      .ing_err_opc(ing_err_opc),
      .ing_err_src(ing_err_src),
      .ing_err_txnid(ing_err_txnid),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
      .ing_dat_valid(ing_dat_valid),
      .ing_dat_flit(ing_dat_flit),
      .ing_ev_valid(ing_ev_valid),
      .ing_ev_class(ing_ev_class),
      .ing_ev_addr(ing_ev_addr),
      .ing_ev_node(ing_ev_node),
      .ing_ev_info(ing_ev_info),
      .ing_ev_cnt(ing_ev_cnt)
  );

  // Egress side of the mesh port
  wire snp_egr_valid, rsp_egr_valid, dat_egr_valid;
  wire [VH_SNP_W-1:0] snp_egr_flit;
  wire [VH_RSP_W-1:0] rsp_egr_flit;
  wire [VH_DAT_W-1:0] dat_egr_flit;
  wire egr_snp_ready, egr_rsp_ready, egr_dat_ready;
  wire snp_out_valid, rsp_out_valid, dat_out_valid;
  wire [VH_SNP_W-1:0] snp_out_flit;
  wire [VH_RSP_W-1:0] rsp_out_flit;
  wire [VH_DAT_W-1:0] dat_out_flit;
  wire snp_out_crd, rsp_out_crd, dat_out_crd;
  wire  egr_perf_dat;
  logic egr_enable = 1'b0;
  int   snp_room = 4;
  int   rsp_room = 6;
  int   dat_room = 8;
  int snp_errors, rsp_errors, dat_errors;
  int snp_pending, rsp_pending, dat_pending;
  int dat_received;
  int perf_dat_seen;

  vh_egr u_egr (
      .clk(clk),
      .rst_n(rst_n),
      .crd_rst_n(rst_n),
      .snp_egr_valid(snp_egr_valid),
      .snp_egr_flit(snp_egr_flit),
      .egr_snp_ready(egr_snp_ready),
      .cmp_egr_rsp_valid(rsp_egr_valid),
      .cmp_egr_rsp_flit(rsp_egr_flit),
      .egr_cmp_rsp_ready(egr_rsp_ready),
      .cmp_egr_dat_valid(dat_egr_valid),
      .cmp_egr_dat_flit(dat_egr_flit),
      .egr_cmp_dat_ready(egr_dat_ready),
      .snp_out_valid(snp_out_valid),
      .snp_out_flit(snp_out_flit),
      .snp_out_crd(snp_out_crd),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_crd(rsp_out_crd),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit(dat_out_flit),
      .dat_out_crd(dat_out_crd),
      .egr_perf_dat(egr_perf_dat)
  );

  tb_egr_port #(
      .W(VH_SNP_W)
  ) u_snp_port (
      .clk(clk),
      .rst_n(rst_n),
      .enable(egr_enable),
      .mesh_room(snp_room),
      .prod_valid(snp_egr_valid),
      .prod_flit(snp_egr_flit),
      .prod_ready(egr_snp_ready),
      .out_valid(snp_out_valid),
      .out_flit(snp_out_flit),
      .out_crd(snp_out_crd),
      .errors(snp_errors),
      .pending(snp_pending),
      .received()
  );

  tb_egr_port #(
      .W(VH_RSP_W)
  ) u_rsp_port (
      .clk(clk),
      .rst_n(rst_n),
      .enable(egr_enable),
      .mesh_room(rsp_room),
      .prod_valid(rsp_egr_valid),
      .prod_flit(rsp_egr_flit),
      .prod_ready(egr_rsp_ready),
      .out_valid(rsp_out_valid),
      .out_flit(rsp_out_flit),
      .out_crd(rsp_out_crd),
      .errors(rsp_errors),
      .pending(rsp_pending),
      .received()
  );

  tb_egr_port #(
      .W(VH_DAT_W)
  ) u_dat_port (
      .clk(clk),
      .rst_n(rst_n),
      .enable(egr_enable),
      .mesh_room(dat_room),
      .prod_valid(dat_egr_valid),
      .prod_flit(dat_egr_flit),
      .prod_ready(egr_dat_ready),
      .out_valid(dat_out_valid),
      .out_flit(dat_out_flit),
      .out_crd(dat_out_crd),
      .errors(dat_errors),
      .pending(dat_pending),
      .received(dat_received)
  );

  always @(posedge clk) if (rst_n && egr_perf_dat) perf_dat_seen++;

  int errors = 0;
  longint cycle = 0;
  string test_name = "none";
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR [%s] cycle %0d: %s", test_name, cycle, msg);
    if (errors >= 10) begin
      $display("TEST FAILED: %s", msg);
      $fatal(1);
    end
  endtask

  // Request classification, written from the protocol tables
  typedef enum int {
    R_GOOD,
    R_ERR,
    R_DROP
  } req_kind_e;

  function automatic bit line_op(input int opc);
    case (opc)
      'h00, 'h01, 'h02, 'h03, 'h04, 'h05, 'h06, 'h07, 'h09, 'h0b, 'h0c, 'h0d: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit atomic_op(input int opc);
    return opc >= 'h10 && opc <= 'h16;
  endfunction

  function automatic bit io_allowed(input int opc);
    case (opc)
      'h06, 'h07, 'h08, 'h09, 'h0a: return 1;
      default: return atomic_op(opc);
    endcase
  endfunction

  function automatic bit core_allowed(input int opc);
    case (opc)
      'h08, 'h09, 'h0a: return 0;
      default: return line_op(opc) || atomic_op(opc);
    endcase
  endfunction

  function automatic int slice_of(input logic [47:0] pa);
    logic [4:0] h;
    h = pa[10:6];
    for (int b = 11; b < 48; b += 5) begin
      for (int k = 0; k < 5; k++) if (b + k < 48) h[k] ^= pa[b+k];
    end
    return int'(h);
  endfunction

  function automatic void classify(input logic [VH_REQ_W-1:0] f, output req_kind_e kind,
                                   output int ev_class);
    int opc, src, size;
    logic [47:0] pa;
    bit known, size_ok;
    opc = f[VH_REQ_OPC_LSB+:5];
    src = f[VH_REQ_SRC_LSB+:7];
    size = f[VH_REQ_SIZE_LSB+:3];
    pa = f[VH_REQ_ADDR_LSB+:48];
    known = line_op(opc) || atomic_op(opc) || opc == 'h08 || opc == 'h0a;
    if (line_op(opc)) size_ok = size == 6 && pa[5:0] == 0;
    else if (opc == 'h08 || opc == 'h0a) size_ok = size <= 6 && (pa[5:0] % (1 << size)) == 0;
    else size_ok = (size == 2 || size == 3) && (pa[5:0] % (1 << size)) == 0;
    kind = R_ERR;
    if (src >= 40) begin
      kind = R_DROP;
      ev_class = VH_EV_BAD_NODE;
    end else if (fence_nodes[src]) ev_class = VH_EV_FENCED;
    else if (!known) ev_class = VH_EV_UNKNOWN_OPC;
    else if (!size_ok) ev_class = VH_EV_BAD_SIZE;
    else if (slice_of(pa) != SLICE) ev_class = VH_EV_WRONG_SLICE;
    else if (src < 32 ? !core_allowed(opc) : !io_allowed(opc)) ev_class = VH_EV_BAD_SRC_KIND;
    else begin
      kind = R_GOOD;
      ev_class = -1;
    end
  endfunction

  // Request generator; most requests are well formed
  function automatic logic [VH_REQ_W-1:0] random_req();
    logic [VH_REQ_W-1:0] f;
    int opc, src, size, r;
    logic [47:0] pa;
    logic [36:0] sla;
    f   = {$urandom(), $urandom(), $urandom()};
    r   = $urandom_range(99, 0);
    src = (r < 3) ? $urandom_range(127, 40) : $urandom_range(39, 0);
    if ($urandom_range(99, 0) < 5) opc = $urandom_range(31, 0);
    else if (src >= 32) begin
      int io_ops[12] = '{'h06, 'h07, 'h08, 'h09, 'h0a, 'h10, 'h11, 'h12, 'h13, 'h14, 'h15, 'h16};
      opc = io_ops[$urandom_range(11, 0)];
    end else begin
      int core_ops[18] = '{
          'h00,
          'h01,
          'h02,
          'h03,
          'h04,
          'h05,
          'h06,
          'h07,
          'h0b,
          'h0c,
          'h0d,
          'h10,
          'h11,
          'h12,
          'h13,
          'h14,
          'h15,
          'h16
      };
      opc = core_ops[$urandom_range(17, 0)];
    end
    if (atomic_op(opc)) size = $urandom_range(3, 2);
    else if (opc == 'h08 || opc == 'h0a) size = $urandom_range(6, 0);
    else size = 6;
    sla = {$urandom(), $urandom()};
    pa = {sla, 5'd0, 6'd0};
    pa[10:6] = 5'(slice_of(pa) ^ SLICE);
    pa[5:0] = ($urandom_range(7, 0) << size) & 6'h3f;
    if ($urandom_range(99, 0) < 4) size = $urandom_range(7, 0);
    if ($urandom_range(99, 0) < 4) pa[10:6] ^= 5'($urandom_range(31, 1));
    f[VH_REQ_OPC_LSB+:5]   = opc[4:0];
    f[VH_REQ_SRC_LSB+:7]   = src[6:0];
    f[VH_REQ_SIZE_LSB+:3]  = size[2:0];
    f[VH_REQ_ADDR_LSB+:48] = pa;
    return f;
  endfunction

  // Response and data flits; most are well formed
  function automatic logic [VH_RSP_W-1:0] random_rsp();
    logic [VH_RSP_W-1:0] f;
    int r, src;
    f = {$urandom(), $urandom()};
    r = $urandom_range(99, 0);
    f[VH_RSP_OPC_LSB+:4] = (r < 45) ? 4'h1 : (r < 90) ? 4'h2 : 4'($urandom_range(15, 0));
    src = ($urandom_range(99, 0) < 4) ? $urandom_range(127, 40) : $urandom_range(39, 0);
    f[VH_RSP_SRC_LSB+:7] = src[6:0];
    return f;
  endfunction

  function automatic logic [VH_DAT_W-1:0] random_dat();
    logic [VH_DAT_W-1:0] f;
    int r, src;
    for (int w = 0; w < VH_DAT_W; w += 32) f[w+:32] = $urandom();
    r = $urandom_range(99, 0);
    f[VH_DAT_OPC_LSB+:3] = (r < 45) ? 3'h2 : (r < 90) ? 3'h3 : 3'($urandom_range(7, 0));
    src = ($urandom_range(99, 0) < 4) ? $urandom_range(127, 40) : $urandom_range(39, 0);
    f[VH_DAT_SRC_LSB+:7] = src[6:0];
    return f;
  endfunction

  // Inbound RSP: SnpResp and CompAck from requesters, and CompAck only from cores
  function automatic int rsp_class_of(input logic [VH_RSP_W-1:0] f);
    int opc = f[VH_RSP_OPC_LSB+:4];
    int src = f[VH_RSP_SRC_LSB+:7];
    if (src >= 40) return VH_EV_BAD_NODE;
    if (fence_nodes[src]) return VH_EV_FENCED;
    if (opc != 1 && opc != 2) return VH_EV_UNKNOWN_OPC;
    if (opc == 2 && src >= 32) return VH_EV_ACK_STRAY;
    if (opc == 1 && f[VH_RSP_RESP_LSB+:3] > 3'd4) return VH_EV_RSP_STRAY;
    return -1;
  endfunction

  // Inbound DAT: WrData from requesters and SnpData only from cores
  function automatic int dat_class_of(input logic [VH_DAT_W-1:0] f);
    int opc = f[VH_DAT_OPC_LSB+:3];
    int src = f[VH_DAT_SRC_LSB+:7];
    if (src >= 40) return VH_EV_BAD_NODE;
    if (fence_nodes[src]) return VH_EV_FENCED;
    if (opc != 2 && opc != 3) return VH_EV_UNKNOWN_OPC;
    if (opc == 3 && src >= 32) return VH_EV_DAT_STRAY;
    return -1;
  endfunction

  // Sender credit counters
  int crd_req, crd_snp, crd_rsp, crd_dat;
  int nocrd_debt = 0;
  int burst_cycles = 0;
  int nocrd_now;
  int pulses_req, pulses_snp, pulses_rsp, pulses_dat;
  int send_pct = 50;
  int nocrd_pct = 0;
  int arb_ready_pct = 100;
  int cmp_ready_pct = 100;
  bit traffic_on = 1'b0;
  logic [VH_REQ_W-1:0] directed_q[$];
  // Single flits of the other channels for directed checks
  bit one_snp, one_rsp, one_dat;
  logic [VH_SNP_W-1:0] one_snp_flit;
  logic [VH_RSP_W-1:0] one_rsp_flit;
  logic [VH_DAT_W-1:0] one_dat_flit;

  // Random flit with the given source and opcode, sent once whatever the credit
  function automatic logic [VH_RSP_W-1:0] send_rsp(input bit [6:0] src, input bit [3:0] opc);
    logic [VH_RSP_W-1:0] f;
    f = random_rsp();
    f[VH_RSP_SRC_LSB+:7] = src;
    f[VH_RSP_OPC_LSB+:4] = opc;
    one_rsp_flit = f;
    one_rsp = 1'b1;
    return f;
  endfunction

  function automatic logic [VH_DAT_W-1:0] send_dat(input bit [6:0] src, input bit [2:0] opc);
    logic [VH_DAT_W-1:0] f;
    f = random_dat();
    f[VH_DAT_SRC_LSB+:7] = src;
    f[VH_DAT_OPC_LSB+:3] = opc;
    one_dat_flit = f;
    one_dat = 1'b1;
    return f;
  endfunction

  // Expected outputs
  logic [VH_REQ_W-1:0] exp_req_q[$];
  logic [19:0] exp_err_q[$];
  logic [VH_RSP_W-1:0] exp_rsp_q[$];
  logic [VH_DAT_W-1:0] exp_dat_q[$];
  int exp_cnt[VH_EV_N];
  int got_cnt[VH_EV_N];
  int n_req_sent;
  int n_req_out;
  bit unknown_backlog_seen;
  always @(posedge clk) if (dut.g_shared[1].backlog > 1) unknown_backlog_seen = 1'b1;
  logic [VH_EV_W+VH_NODE_W+VH_EV_INFO_W-1:0] rec_q[$];
  logic [VH_PA_W-1:0] rec_addr_q[$];

  // Draws whether a flit goes out without credit, and expects its event when it does
  function automatic bit send_without_credit();
    if ($urandom_range(99, 0) >= nocrd_pct) return 1'b0;
    exp_cnt[VH_EV_NO_CREDIT]++;
    nocrd_now++;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      req_in_valid <= 1'b0;
      snp_in_valid <= 1'b0;
      rsp_in_valid <= 1'b0;
      dat_in_valid <= 1'b0;
      crd_req = 0;
      crd_snp = 0;
      crd_rsp = 0;
      crd_dat = 0;
      nocrd_debt = 0;
      nocrd_now = 0;
    end else begin
      nocrd_debt = (nocrd_debt + nocrd_now > 0) ? nocrd_debt + nocrd_now - 1 : 0;
      nocrd_now  = 0;
      if (req_in_crd) begin
        crd_req++;
        pulses_req++;
      end
      if (snp_in_crd) begin
        crd_snp++;
        pulses_snp++;
      end
      if (rsp_in_crd) begin
        crd_rsp++;
        pulses_rsp++;
      end
      if (dat_in_crd) begin
        crd_dat++;
        pulses_dat++;
      end
      req_in_valid <= 1'b0;
      snp_in_valid <= 1'b0;
      rsp_in_valid <= 1'b0;
      dat_in_valid <= 1'b0;
      if (burst_cycles > 0) begin
        // Every channel at once, with no credit given out yet
        burst_cycles--;
        exp_cnt[VH_EV_NO_CREDIT] += 4;
        nocrd_now += 4;
        req_in_valid <= 1'b1;
        req_in_flit  <= random_req();
        snp_in_valid <= 1'b1;
        snp_in_flit  <= {$urandom(), $urandom(), $urandom()};
        rsp_in_valid <= 1'b1;
        rsp_in_flit  <= {$urandom(), $urandom()};
        dat_in_valid <= 1'b1;
        dat_in_flit  <= {11{$urandom()}};
      end else if (directed_q.size() > 0 || one_snp || one_rsp || one_dat) begin
        // Directed flits are sent whatever the credit, and the test sets the expectations
        if (directed_q.size() > 0) begin
          req_in_valid <= 1'b1;
          req_in_flit  <= directed_q.pop_front();
        end
        if (one_snp) begin
          if (crd_snp > 0) crd_snp--;
          snp_in_valid <= 1'b1;
          snp_in_flit  <= one_snp_flit;
          one_snp = 1'b0;
        end
        if (one_rsp) begin
          if (crd_rsp > 0) crd_rsp--;
          rsp_in_valid <= 1'b1;
          rsp_in_flit  <= one_rsp_flit;
          one_rsp = 1'b0;
        end
        if (one_dat) begin
          if (crd_dat > 0) crd_dat--;
          dat_in_valid <= 1'b1;
          dat_in_flit  <= one_dat_flit;
          one_dat = 1'b0;
        end
      end else if (traffic_on) begin
        if ($urandom_range(99, 0) < send_pct) begin
          logic [VH_REQ_W-1:0] f;
          req_kind_e kind;
          int evc;
          f = random_req();
          if (crd_req > 0) begin
            crd_req--;
            classify(f, kind, evc);
            if (kind == R_GOOD) exp_req_q.push_back(f);
            else if (kind == R_ERR)
              exp_err_q.push_back({f[VH_REQ_OPC_LSB+:5], f[VH_REQ_SRC_LSB+:7], f[VH_REQ_TXN_LSB+:8]
                                  });
            if (evc >= 0) exp_cnt[evc]++;
            n_req_sent++;
            req_in_valid <= 1'b1;
            req_in_flit  <= f;
          end else if (send_without_credit()) begin
            req_in_valid <= 1'b1;
            req_in_flit  <= f;
          end
        end
        if ($urandom_range(99, 0) < send_pct / 4) begin
          if (crd_snp > 0) begin
            crd_snp--;
            exp_cnt[VH_EV_SNP_IN]++;
            snp_in_valid <= 1'b1;
            snp_in_flit  <= {$urandom(), $urandom(), $urandom()};
          end else if (send_without_credit()) begin
            snp_in_valid <= 1'b1;
            snp_in_flit  <= {$urandom(), $urandom(), $urandom()};
          end
        end
        if ($urandom_range(99, 0) < send_pct) begin
          logic [VH_RSP_W-1:0] f;
          int c;
          f = random_rsp();
          if (crd_rsp > 0) begin
            crd_rsp--;
            c = rsp_class_of(f);
            if (c < 0) exp_rsp_q.push_back(f);
            else exp_cnt[c]++;
            rsp_in_valid <= 1'b1;
            rsp_in_flit  <= f;
          end else if (send_without_credit()) begin
            rsp_in_valid <= 1'b1;
            rsp_in_flit  <= f;
          end
        end
        if ($urandom_range(99, 0) < send_pct) begin
          logic [VH_DAT_W-1:0] f;
          int c;
          f = random_dat();
          if (crd_dat > 0) begin
            crd_dat--;
            c = dat_class_of(f);
            if (c < 0) exp_dat_q.push_back(f);
            else exp_cnt[c]++;
            dat_in_valid <= 1'b1;
            dat_in_flit  <= f;
          end else if (send_without_credit()) begin
            dat_in_valid <= 1'b1;
            dat_in_flit  <= f;
          end
        end
      end
    end
  end

  // Consumers and output checks
  always @(posedge clk) begin
    if (!rst_n) begin
      arb_ing_req_ready <= 1'b0;
      cmp_ing_err_ready <= 1'b0;
    end else begin
      if (ing_req_valid && arb_ing_req_ready) begin
        n_req_out++;
        if (exp_req_q.size() == 0) fail("unexpected request to the arbiter");
        else if (ing_req_flit !== exp_req_q.pop_front()) fail("request to the arbiter differs");
      end
      if (ing_err_valid && cmp_ing_err_ready) begin
        if (exp_err_q.size() == 0) fail("unexpected error completion request");
        else if ({ing_err_opc, ing_err_src, ing_err_txnid} !== exp_err_q.pop_front())
          fail("error completion request differs");
      end
      if (ing_rsp_valid) begin
        if (exp_rsp_q.size() == 0) fail("unexpected RSP flit");
        else if (ing_rsp_flit !== exp_rsp_q.pop_front()) fail("RSP flit differs");
      end
      if (ing_dat_valid) begin
        if (exp_dat_q.size() == 0) fail("unexpected DAT flit");
        else if (ing_dat_flit !== exp_dat_q.pop_front()) fail("DAT flit differs");
      end
      for (int c = 0; c < VH_EV_N; c++) if (ing_ev_cnt[c]) got_cnt[c]++;
      if (ing_ev_valid) begin
        rec_q.push_back({ing_ev_class, ing_ev_node, ing_ev_info});
        rec_addr_q.push_back(ing_ev_addr);
      end
      if (ing_ev_valid && !ing_ev_cnt[ing_ev_class]) fail("logged event has no count pulse");
      arb_ing_req_ready <= ($urandom_range(99, 0) < arb_ready_pct);
      cmp_ing_err_ready <= ($urandom_range(99, 0) < cmp_ready_pct);
    end
  end

  task automatic reset_dut();
    traffic_on = 0;
    rst_n <= 1'b0;
    dir_init_done <= 1'b0;
    @(posedge clk);
    exp_req_q.delete();
    exp_err_q.delete();
    exp_rsp_q.delete();
    exp_dat_q.delete();
    rec_q.delete();
    rec_addr_q.delete();
    foreach (exp_cnt[c]) begin
      exp_cnt[c] = 0;
      got_cnt[c] = 0;
    end
    pulses_req = 0;
    pulses_snp = 0;
    pulses_rsp = 0;
    pulses_dat = 0;
    n_req_sent = 0;
    n_req_out  = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drain_and_check();
    traffic_on = 0;
    arb_ready_pct = 100;
    cmp_ready_pct = 100;
    repeat (60 + nocrd_debt) @(posedge clk);
    if (exp_req_q.size() != 0)
      fail($sformatf("%0d requests never reached the arbiter", exp_req_q.size()));
    if (exp_err_q.size() != 0)
      fail($sformatf("%0d malformed requests never reported", exp_err_q.size()));
    if (exp_rsp_q.size() != 0 || exp_dat_q.size() != 0) fail("RSP or DAT flits lost");
    if (crd_req != 8 || crd_snp != 8 || crd_rsp != 8 || crd_dat != 8)
      fail($sformatf(
           "sender credits %0d %0d %0d %0d after drain", crd_req, crd_snp, crd_rsp, crd_dat));
    foreach (exp_cnt[c])
      if (exp_cnt[c] != got_cnt[c])
        fail($sformatf("event class %0d counted %0d, expected %0d", c, got_cnt[c], exp_cnt[c]));
    $display(
        "[%s] requests %0d, events %0d no-credit %0d bad-node %0d unknown %0d size %0d slice %0d kind %0d ack %0d dat %0d",
        test_name, n_req_sent, got_cnt.sum(), got_cnt[VH_EV_NO_CREDIT], got_cnt[VH_EV_BAD_NODE],
        got_cnt[VH_EV_UNKNOWN_OPC], got_cnt[VH_EV_BAD_SIZE], got_cnt[VH_EV_WRONG_SLICE],
        got_cnt[VH_EV_BAD_SRC_KIND], got_cnt[VH_EV_ACK_STRAY], got_cnt[VH_EV_DAT_STRAY]);
  endtask

  // Credits before and after init, and the unloaded latency
  task automatic test_init_latency();
    logic [VH_REQ_W-1:0] f;
    req_kind_e kind;
    int evc;
    longint t0;
    test_name = "init_latency";
    reset_dut();
    repeat (20) @(posedge clk);
    if (pulses_req + pulses_snp + pulses_rsp + pulses_dat != 0) fail("credit returned before init");
    // A flit before init has no credit and is dropped
    directed_q.push_back(random_req());
    exp_cnt[VH_EV_NO_CREDIT]++;
    repeat (2) @(posedge clk);
    dir_init_done <= 1'b1;
    repeat (20) @(posedge clk);
    if (pulses_req != 8 || pulses_snp != 8 || pulses_rsp != 8 || pulses_dat != 8)
      fail($sformatf(
           "initial credits %0d %0d %0d %0d", pulses_req, pulses_snp, pulses_rsp, pulses_dat));
    do begin
      f = random_req();
      classify(f, kind, evc);
    end while (kind != R_GOOD);
    exp_req_q.push_back(f);
    crd_req--;
    directed_q.push_back(f);
    @(posedge clk);
    t0 = cycle;
    while (!ing_req_valid && cycle - t0 < 20) @(posedge clk);
    if (cycle - t0 != 2) fail($sformatf("request latency %0d cycles", cycle - t0));
    drain_and_check();
  endtask

  // Expected record of one inbound flit; channel records carry htid[7:0] except for REQ
  function automatic logic [VH_EV_W+VH_NODE_W+VH_EV_INFO_W-1:0] chan_rec(
      input int cls, input int chan, input int node, input int opc, input int id);
    return {5'(cls), 7'(node), 2'(chan), 1'b0, 5'(opc), 8'(id)};
  endfunction

  task automatic expect_record(input logic [VH_EV_W+VH_NODE_W+VH_EV_INFO_W-1:0] rec,
                               input string what);
    repeat (4) @(posedge clk);
    if (rec_q.size() != 1) fail($sformatf("%s: %0d records logged", what, rec_q.size()));
    else if (rec_q[0] !== rec) fail($sformatf("%s: record %h, expected %h", what, rec_q[0], rec));
    rec_q.delete();
    rec_addr_q.delete();
  endtask

  // One flit on the SNP, RSP and DAT channel each before any credit is given, then every
  // malformed RSP and DAT case of the specification one at a time with its record
  task automatic test_inbound_checks();
    logic [VH_SNP_W-1:0] sf;
    logic [VH_RSP_W-1:0] rf;
    logic [VH_DAT_W-1:0] df;
    test_name = "inbound_checks";
    reset_dut();
    repeat (4) @(posedge clk);

    sf = {$urandom(), $urandom(), $urandom()};
    sf[VH_SNP_SRC_LSB+:7] = 7'd12;
    one_snp_flit = sf;
    one_snp = 1'b1;
    exp_cnt[VH_EV_NO_CREDIT]++;
    expect_record(
        {5'(VH_EV_NO_CREDIT), 7'd12, 2'd1, 1'b0, 1'b0, sf[VH_SNP_OPC_LSB+:4], sf[VH_SNP_HTID_LSB+:8]
        }, "SNP without credit");
    if (rec_addr_q.size() != 0) fail("record queue not emptied");

    rf = send_rsp(7'd3, 4'h1);
    exp_cnt[VH_EV_NO_CREDIT]++;
    expect_record(chan_rec(VH_EV_NO_CREDIT, 2, 3, 1, rf[VH_RSP_HTID_LSB+:8]), "RSP without credit");

    df = send_dat(7'd35, 3'h2);
    exp_cnt[VH_EV_NO_CREDIT]++;
    expect_record(chan_rec(VH_EV_NO_CREDIT, 3, 35, 2, df[VH_DAT_HTID_LSB+:8]),
                  "DAT without credit");

    // The sender still gets exactly 8 credits per channel
    dir_init_done <= 1'b1;
    repeat (20) @(posedge clk);
    if (pulses_snp != 8 || pulses_rsp != 8 || pulses_dat != 8)
      fail($sformatf("credits after drops %0d %0d %0d", pulses_snp, pulses_rsp, pulses_dat));

    // RSP from a node above 39, unknown opcodes, and CompAck from an I/O agent
    for (int k = 0; k < 4; k++) begin
      int src = (k == 0) ? 40 : (k == 1) ? 127 : (k == 2) ? 5 : 36;
      int opc = (k == 0) ? 2 : (k == 1) ? 1 : (k == 2) ? 3 + 6 * ($urandom() % 2) : 2;
      int cls = (k < 2) ? VH_EV_BAD_NODE : (k == 2) ? VH_EV_UNKNOWN_OPC : VH_EV_ACK_STRAY;
      rf = send_rsp(7'(src), 4'(opc));
      exp_cnt[cls]++;
      if (cls == VH_EV_ACK_STRAY)
        expect_record({5'(cls), 7'(src), 7'd0, rf[VH_RSP_HTID_LSB+:9]}, "CompAck from I/O");
      else
        expect_record(chan_rec(cls, 2, src, opc, rf[VH_RSP_HTID_LSB+:8]), $sformatf(
                      "RSP case %0d", k));
    end
    rf = send_rsp(7'd0, 4'h0);
    exp_cnt[VH_EV_UNKNOWN_OPC]++;
    expect_record(chan_rec(VH_EV_UNKNOWN_OPC, 2, 0, 0, rf[VH_RSP_HTID_LSB+:8]), "RSP opcode 0");

    // A SnpResp from an I/O agent passes; the snoop engine calls it a stray
    rf = random_rsp();
    rf[VH_RSP_SRC_LSB+:7] = 7'd39;
    rf[VH_RSP_OPC_LSB+:4] = 4'h1;
    rf[VH_RSP_RESP_LSB+:3] = 3'($urandom_range(4, 0));
    one_rsp_flit = rf;
    one_rsp = 1'b1;
    exp_rsp_q.push_back(rf);
    repeat (4) @(posedge clk);
    if (rec_q.size() != 0) fail("SnpResp from an I/O agent logged by the ingress");

    // SnpResp states: SD passes, the undefined 5 to 7 are strays with the state in the record
    for (int state = 4; state < 8; state++) begin
      rf = random_rsp();
      rf[VH_RSP_SRC_LSB+:7] = 7'd17;
      rf[VH_RSP_OPC_LSB+:4] = 4'h1;
      rf[VH_RSP_RESP_LSB+:3] = 3'(state);
      one_rsp_flit = rf;
      one_rsp = 1'b1;
      if (state == 4) begin
        exp_rsp_q.push_back(rf);
        repeat (4) @(posedge clk);
        if (rec_q.size() != 0) fail("SnpResp in SD logged by the ingress");
      end else begin
        exp_cnt[VH_EV_RSP_STRAY]++;
        expect_record({5'(VH_EV_RSP_STRAY), 7'd17, 3'd0, 3'(state), 1'b0, rf[VH_RSP_HTID_LSB+:9]},
                      $sformatf("SnpResp state %0d", state));
      end
    end

    // DAT from a node above 39, every opcode that is not inbound, and SnpData from I/O
    for (int opc = 0; opc < 8; opc++) begin
      if (opc == 2 || opc == 3) continue;
      df = random_dat();
      df[VH_DAT_SRC_LSB+:7] = 7'($urandom_range(39, 0));
      df[VH_DAT_OPC_LSB+:3] = 3'(opc);
      one_dat_flit = df;
      one_dat = 1'b1;
      exp_cnt[VH_EV_UNKNOWN_OPC]++;
      expect_record(chan_rec(
                    VH_EV_UNKNOWN_OPC, 3, df[VH_DAT_SRC_LSB+:7], opc, df[VH_DAT_HTID_LSB+:8]),
                    $sformatf("DAT opcode %0d", opc));
    end
    df = send_dat(7'd64, 3'h3);
    exp_cnt[VH_EV_BAD_NODE]++;
    expect_record(chan_rec(VH_EV_BAD_NODE, 3, 64, 3, df[VH_DAT_HTID_LSB+:8]), "DAT from node 64");
    df = send_dat(7'd33, 3'h3);
    exp_cnt[VH_EV_DAT_STRAY]++;
    expect_record(
        {5'(VH_EV_DAT_STRAY), 7'd33, 3'h3, df[VH_DAT_BEAT_BIT], 3'd0, df[VH_DAT_HTID_LSB+:9]},
        "SnpData from I/O");
    df = send_dat(7'd33, 3'h2);
    exp_dat_q.push_back(df);
    repeat (4) @(posedge clk);
    if (rec_q.size() != 0) fail("WrData from an I/O agent logged");

    // Unknown opcodes on REQ, RSP and DAT in one cycle are all counted
    begin
      logic [VH_REQ_W-1:0] qf;
      qf = random_req();
      qf[VH_REQ_OPC_LSB+:5] = 5'h1f;
      qf[VH_REQ_SRC_LSB+:7] = 7'd4;
      exp_err_q.push_back({qf[VH_REQ_OPC_LSB+:5], qf[VH_REQ_SRC_LSB+:7], qf[VH_REQ_TXN_LSB+:8]});
      crd_req--;
      directed_q.push_back(qf);
      // The request is decoded one cycle after the others arrive
      unknown_backlog_seen = 1'b0;
      @(posedge clk);
      rf = send_rsp(7'd4, 4'hf);
      df = send_dat(7'd4, 3'h7);
      exp_cnt[VH_EV_UNKNOWN_OPC] += 3;
    end
    repeat (6) @(posedge clk);
    if (!unknown_backlog_seen) fail("three unknown opcodes did not meet in one cycle");
    drain_and_check();
  endtask

  // Flits without credit on all four channels for many cycles; each one is counted
  task automatic test_nocrd_burst();
    test_name = "nocrd_burst";
    reset_dut();
    repeat (4) @(posedge clk);
    burst_cycles = 300;
    wait (burst_cycles == 0);
    dir_init_done <= 1'b1;
    repeat (20) @(posedge clk);
    drain_and_check();
  endtask

  task automatic test_random(input string name, input int send, input int nocrd, input int arb_rdy,
                             input int cmp_rdy, input int cycles);
    test_name = name;
    reset_dut();
    repeat (2) @(posedge clk);
    dir_init_done <= 1'b1;
    send_pct = send;
    nocrd_pct = nocrd;
    arb_ready_pct = arb_rdy;
    cmp_ready_pct = cmp_rdy;
    repeat (12) @(posedge clk);
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
    drain_and_check();
  endtask

  // Reset in the middle of traffic, then a request in the first cycle after init
  task automatic test_reset_mid();
    test_random("reset_mid_a", 60, 5, 60, 60, 500);
    traffic_on = 1;
    repeat (37) @(posedge clk);
    test_random("reset_mid_b", 60, 5, 70, 50, 1500);
  endtask

  // Egress credit counters, with receivers that hand out fewer and more credits than the
  // counter holds
  task automatic test_egress(input int snp, input int rsp, input int dat, input int cycles);
    test_name = $sformatf("egress_%0d_%0d_%0d", snp, rsp, dat);
    reset_dut();
    snp_room = snp;
    rsp_room = rsp;
    dat_room = dat;
    perf_dat_seen = 0;
    repeat (40) @(posedge clk);
    egr_enable = 1'b1;
    repeat (cycles) @(posedge clk);
    egr_enable = 1'b0;
    repeat (80) @(posedge clk);
    if (snp_pending + rsp_pending + dat_pending != 0)
      fail($sformatf("flits stuck in egress: %0d %0d %0d", snp_pending, rsp_pending, dat_pending));
    if (perf_dat_seen != dat_received) fail("DAT performance pulses differ from flits sent");
    $display("[%s] DAT flits %0d", test_name, dat_received);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    dir_init_done = 1'b0;
    req_in_valid = 1'b0;
    snp_in_valid = 1'b0;
    rsp_in_valid = 1'b0;
    dat_in_valid = 1'b0;
    one_snp = 1'b0;
    one_rsp = 1'b0;
    one_dat = 1'b0;
    test_init_latency();
    test_inbound_checks();
    test_random("full_rate", 100, 0, 100, 100, 3000);
    test_random("backpressure", 80, 10, 40, 30, 5000);
    test_random("no_credit", 90, 40, 20, 20, 3000);
    test_reset_mid();
    // Fenced nodes: their RSP and DAT flits are dropped and their requests refused
    fence_nodes = 40'h80_0000_8421;
    test_random("fenced", 90, 10, 60, 60, 3000);
    fence_nodes = '0;
    test_nocrd_burst();
    test_egress(4, 6, 8, 3000);
    test_egress(15, 1, 22, 3000);
    errors += snp_errors + rsp_errors + dat_errors;
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #2_000_000;
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule

// One egress channel: producer, mesh receiver with its own buffers, and the checks
module tb_egr_port #(
    parameter int W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input int mesh_room,
    output logic prod_valid,
    output logic [W-1:0] prod_flit,
    input logic prod_ready,
    input logic out_valid,
    input logic [W-1:0] out_flit,
    output logic out_crd,
    output int errors,
    output int pending,
    output int received
);

  logic [W-1:0] expect_q[$];
  int to_give;
  int buffered;
  int held;
  int counter;
  bit started;

  assign pending = expect_q.size();

  task automatic port_fail(input string msg);
    errors++;
    $display("ERROR [egress W=%0d] %s", W, msg);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
      out_crd <= 1'b0;
      expect_q.delete();
      buffered = 0;
      held = 0;
      counter = 0;
      started = 0;
      received = 0;
    end else begin
      bit send;
      send = prod_valid && prod_ready;
      if (!started) begin
        to_give = mesh_room;
        started = 1;
      end

      // Ready follows a saturating credit count
      if (prod_ready !== (counter != 0))
        port_fail($sformatf("ready %0b with %0d credits", prod_ready, counter));
      if (prod_valid && counter != 0 && !prod_ready) port_fail("bubble with credits left");
      if (out_crd && !send) counter = (counter == 15) ? 15 : counter + 1;
      else if (send && !out_crd) counter--;

      // Receiver side
      if (out_valid) begin
        received++;
        if (held == 0) port_fail("flit sent without a credit");
        else held--;
        buffered++;
        if (expect_q.size() == 0) port_fail("unexpected flit");
        else if (out_flit !== expect_q.pop_front()) port_fail("flit differs or out of order");
      end
      if (buffered > 0 && $urandom_range(2, 0) == 0) begin
        buffered--;
        to_give++;
      end
      out_crd <= 1'b0;
      if (to_give > 0 && $urandom_range(3, 0) != 0) begin
        out_crd <= 1'b1;
        to_give--;
        held++;
      end

      // Producer holds a flit until it is taken
      if (send) expect_q.push_back(prod_flit);
      if (!(prod_valid && !prod_ready)) begin
        prod_valid <= enable && ($urandom_range(3, 0) != 0);
        for (int w = 0; w < W; w += 32) prod_flit[w+:32] <= $urandom();
      end
    end
  end

endmodule
