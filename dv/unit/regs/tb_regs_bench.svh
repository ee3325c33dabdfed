// Signals, vh_regs and vh_ras instances and APB tasks shared by tb_regs and tb_ras

logic clk = 1'b0;
logic rst_n = 1'b0;
always #5 clk = ~clk;

// APB
logic        apb_psel = 1'b0;
logic        apb_penable = 1'b0;
logic        apb_pwrite = 1'b0;
logic [11:0] apb_paddr = '0;
logic [31:0] apb_pwdata = '0;
logic [ 3:0] apb_pstrb = '0;
logic [ 2:0] apb_pprot = '0;
wire  [31:0] apb_prdata;
wire         apb_pready;
wire         apb_pslverr;

logic [39:0] fence_nodes = '0;

// Performance pulses
logic        arb_perf_accept = 1'b0;
logic        arb_perf_retry = 1'b0;
logic        arb_perf_decline = 1'b0;
logic        trk_perf_llc_hit = 1'b0;
logic        trk_perf_llc_miss = 1'b0;
logic        snp_perf_sent = 1'b0;
logic        egr_perf_dat = 1'b0;
logic        mem_perf_rd = 1'b0;
logic        mem_perf_wr = 1'b0;
logic        sf_perf_evict = 1'b0;
logic [ 6:0] trk_perf_busy = '0;

// Register window and configuration
wire         reg_ras_valid;
wire         reg_ras_write;
wire  [11:0] reg_ras_addr;
wire  [31:0] reg_ras_wdata;
wire  [ 3:0] reg_ras_wstrb;
wire  [31:0] ras_reg_rdata;
wire         ras_reg_err;
wire  [15:0] cfg_tick_div;
wire  [ 3:0] cfg_timeout;
wire  [ 6:0] cfg_pf_thresh;
wire  [27:0] cfg_qos_share;
wire  [15:0] cfg_grant_reclaim;
wire  [ 7:0] cfg_qos_aging;
wire         cfg_scrub_en;
wire  [15:0] cfg_scrub_interval;
wire  [ 3:0] cfg_bi_timeout;
wire  [11:0] cfg_fence_limit;

// Event sources in port order: ing, arb, trk, sf, llt, snp, lld, mem, dbuf, fence
logic        ev_valid                   [SRC_N];
logic [ 4:0] ev_class                   [SRC_N];
logic [47:0] ev_addr                    [SRC_N];
logic [ 6:0] ev_node                    [SRC_N];
logic [15:0] ev_info                    [SRC_N];
logic [31:0] ev_cnt                     [SRC_N];

wire         ras_p0_req_valid;
wire  [ 9:0] ras_p0_req_set;
logic        trk_ras_p0_gnt = 1'b0;
wire  [15:0] ras_llt_scrub_drop;
logic        lld_ras_scrub_done = 1'b0;
logic [15:0] lld_ras_scrub_drop = 16'd0;
wire         irq;

vh_regs u_regs (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pprot(apb_pprot),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .strap_node_id(strap_node_id),
    .strap_slice_idx(strap_slice_idx),
    .dir_init_done(dir_init_done),
    .fence_nodes(fence_nodes),
    .arb_perf_accept(arb_perf_accept),
    .arb_perf_retry(arb_perf_retry),
    .arb_perf_decline(arb_perf_decline),
    .trk_perf_llc_hit(trk_perf_llc_hit),
    .trk_perf_llc_miss(trk_perf_llc_miss),
    .snp_perf_sent(snp_perf_sent),
    .egr_perf_dat(egr_perf_dat),
    .mem_perf_rd(mem_perf_rd),
    .mem_perf_wr(mem_perf_wr),
    .sf_perf_evict(sf_perf_evict),
    .trk_perf_busy(trk_perf_busy),
    .reg_ras_valid(reg_ras_valid),
    .reg_ras_write(reg_ras_write),
    .reg_ras_addr(reg_ras_addr),
    .reg_ras_wdata(reg_ras_wdata),
    .reg_ras_wstrb(reg_ras_wstrb),
    .ras_reg_rdata(ras_reg_rdata),
    .ras_reg_err(ras_reg_err),
    .cfg_tick_div(cfg_tick_div),
    .cfg_timeout(cfg_timeout),
    .cfg_pf_thresh(cfg_pf_thresh),
    .cfg_qos_share(cfg_qos_share),
    .cfg_grant_reclaim(cfg_grant_reclaim),
    .cfg_qos_aging(cfg_qos_aging),
    .cfg_scrub_en(cfg_scrub_en),
    .cfg_scrub_interval(cfg_scrub_interval),
    .cfg_bi_timeout(cfg_bi_timeout),
    .cfg_fence_limit(cfg_fence_limit)
);

vh_ras u_ras (
    .ing_ev_valid(ev_valid[0]),
    .ing_ev_class(ev_class[0]),
    .ing_ev_addr(ev_addr[0]),
    .ing_ev_node(ev_node[0]),
    .ing_ev_info(ev_info[0]),
    .ing_ev_cnt(ev_cnt[0]),
    .arb_ev_valid(ev_valid[1]),
    .arb_ev_class(ev_class[1]),
    .arb_ev_addr(ev_addr[1]),
    .arb_ev_node(ev_node[1]),
    .arb_ev_info(ev_info[1]),
    .arb_ev_cnt(ev_cnt[1]),
    .trk_ev_valid(ev_valid[2]),
    .trk_ev_class(ev_class[2]),
    .trk_ev_addr(ev_addr[2]),
    .trk_ev_node(ev_node[2]),
    .trk_ev_info(ev_info[2]),
    .trk_ev_cnt(ev_cnt[2]),
    .sf_ev_valid(ev_valid[3]),
    .sf_ev_class(ev_class[3]),
    .sf_ev_addr(ev_addr[3]),
    .sf_ev_node(ev_node[3]),
    .sf_ev_info(ev_info[3]),
    .sf_ev_cnt(ev_cnt[3]),
    .llt_ev_valid(ev_valid[4]),
    .llt_ev_class(ev_class[4]),
    .llt_ev_addr(ev_addr[4]),
    .llt_ev_node(ev_node[4]),
    .llt_ev_info(ev_info[4]),
    .llt_ev_cnt(ev_cnt[4]),
    .snp_ev_valid(ev_valid[5]),
    .snp_ev_class(ev_class[5]),
    .snp_ev_addr(ev_addr[5]),
    .snp_ev_node(ev_node[5]),
    .snp_ev_info(ev_info[5]),
    .snp_ev_cnt(ev_cnt[5]),
    .lld_ev_valid(ev_valid[6]),
    .lld_ev_class(ev_class[6]),
    .lld_ev_addr(ev_addr[6]),
    .lld_ev_node(ev_node[6]),
    .lld_ev_info(ev_info[6]),
    .lld_ev_cnt(ev_cnt[6]),
    .mem_ev_valid(ev_valid[7]),
    .mem_ev_class(ev_class[7]),
    .mem_ev_addr(ev_addr[7]),
    .mem_ev_node(ev_node[7]),
    .mem_ev_info(ev_info[7]),
    .mem_ev_cnt(ev_cnt[7]),
    .dbuf_ev_valid(ev_valid[8]),
    .dbuf_ev_class(ev_class[8]),
    .dbuf_ev_addr(ev_addr[8]),
    .dbuf_ev_node(ev_node[8]),
    .dbuf_ev_info(ev_info[8]),
    .dbuf_ev_cnt(ev_cnt[8]),
    .fence_ev_valid(ev_valid[9]),
    .fence_ev_class(ev_class[9]),
    .fence_ev_addr(ev_addr[9]),
    .fence_ev_node(ev_node[9]),
    .fence_ev_info(ev_info[9]),
    .fence_ev_cnt(ev_cnt[9]),
    .clk(clk),
    .rst_n(rst_n),
    .dir_init_done(dir_init_done),
    .cfg_scrub_en(cfg_scrub_en),
    .cfg_scrub_interval(cfg_scrub_interval),
    .ras_p0_req_valid(ras_p0_req_valid),
    .ras_p0_req_set(ras_p0_req_set),
    .trk_ras_p0_gnt(trk_ras_p0_gnt),
    .ras_llt_scrub_drop(ras_llt_scrub_drop),
    .lld_ras_scrub_done(lld_ras_scrub_done),
    .lld_ras_scrub_drop(lld_ras_scrub_drop),
    .reg_ras_valid(reg_ras_valid),
    .reg_ras_write(reg_ras_write),
    .reg_ras_addr(reg_ras_addr),
    .reg_ras_wdata(reg_ras_wdata),
    .reg_ras_wstrb(reg_ras_wstrb),
    .ras_reg_rdata(ras_reg_rdata),
    .ras_reg_err(ras_reg_err),
    .irq(irq)
);

int errors = 0;

task automatic check(string what, logic [31:0] got, logic [31:0] expected);
  if (got !== expected) begin
    errors++;
    $display("ERROR %s: got %h expected %h", what, got, expected);
  end
endtask

// APB setup and access phases, and the idle cycle after the transfer
task automatic apb_start(input bit write, input [11:0] addr, input [31:0] data, input [3:0] strobe);
  @(negedge clk);
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = write;
  apb_paddr = addr;
  apb_pwdata = data;
  apb_pstrb = write ? strobe : 4'h0;
  @(negedge clk);
  apb_penable = 1'b1;
endtask

task automatic apb_end();
  @(negedge clk);
  apb_psel = 1'b0;
  apb_penable = 1'b0;
endtask

task automatic finish_test();
  if (errors == 0) $display("TEST PASSED");
  else begin
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1);
  end
  $finish;
endtask
