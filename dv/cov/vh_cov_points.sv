// Functional cover points of the test plan, taken at the slice ports
module vh_cov_points (
    input logic clk,
    vh_tb_if tif
);
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_regmap.vh"

  localparam int AXI_READS = 48;
  localparam int AXI_WRITES = 32;

  // Decoded inbound and outbound fields
  logic [4:0] req_opc;
  logic [6:0] req_src;
  logic [7:0] req_txnid;
  logic [3:0] snp_opc;
  logic [6:0] snp_tgt;
  logic [8:0] snp_htid;
  logic [3:0] rsp_in_opc;
  logic [6:0] rsp_in_src;
  logic [8:0] rsp_in_htid;
  logic [2:0] rsp_in_state;
  logic [3:0] rsp_out_opc;
  logic [6:0] rsp_out_tgt;
  logic [7:0] rsp_out_txnid;
  logic [1:0] rsp_out_err;
  logic [1:0] rsp_out_qos;
  logic [2:0] dat_out_opc;
  logic [6:0] dat_out_tgt;
  logic [7:0] dat_out_txnid;
  logic [1:0] dat_out_err;
  logic [3:0] dat_out_poison;
  logic [2:0] dat_in_opc;

  assign req_opc = tif.req_in_flit[VH_REQ_OPC_LSB+:5];
  assign req_src = tif.req_in_flit[VH_REQ_SRC_LSB+:7];
  assign req_txnid = tif.req_in_flit[VH_REQ_TXN_LSB+:8];
  assign snp_opc = tif.snp_out_flit[VH_SNP_OPC_LSB+:4];
  assign snp_tgt = tif.snp_out_flit[VH_SNP_TGT_LSB+:7];
  assign snp_htid = tif.snp_out_flit[VH_SNP_HTID_LSB+:9];
  assign rsp_in_opc = tif.rsp_in_flit[VH_RSP_OPC_LSB+:4];
  assign rsp_in_src = tif.rsp_in_flit[VH_RSP_SRC_LSB+:7];
  assign rsp_in_htid = tif.rsp_in_flit[VH_RSP_HTID_LSB+:9];
  assign rsp_in_state = tif.rsp_in_flit[VH_RSP_RESP_LSB+:3];
  assign rsp_out_opc = tif.rsp_out_flit[VH_RSP_OPC_LSB+:4];
  assign rsp_out_tgt = tif.rsp_out_flit[VH_RSP_TGT_LSB+:7];
  assign rsp_out_txnid = tif.rsp_out_flit[VH_RSP_TXN_LSB+:8];
  assign rsp_out_err = tif.rsp_out_flit[VH_RSP_ERR_LSB+:2];
  assign rsp_out_qos = tif.rsp_out_flit[VH_RSP_QOS_LSB+:2];
  assign dat_out_opc = tif.dat_out_flit[VH_DAT_OPC_LSB+:3];
  assign dat_out_tgt = tif.dat_out_flit[VH_DAT_TGT_LSB+:7];
  assign dat_out_txnid = tif.dat_out_flit[VH_DAT_TXN_LSB+:8];
  assign dat_out_err = tif.dat_out_flit[VH_DAT_ERR_LSB+:2];
  assign dat_out_poison = tif.dat_out_flit[VH_DAT_PSN_LSB+:4];
  assign dat_in_opc = tif.dat_in_flit[VH_DAT_OPC_LSB+:3];

  logic req;
  logic snp;
  logic snp_resp;
  logic rsp_out;
  logic dat_out;
  assign req = tif.rst_n && tif.req_in_valid;
  assign snp = tif.rst_n && tif.snp_out_valid;
  assign snp_resp = tif.rst_n && tif.rsp_in_valid && rsp_in_opc == VH_RSP_SNP_RESP;
  assign rsp_out = tif.rst_n && tif.rsp_out_valid;
  assign dat_out = tif.rst_n && tif.dat_out_valid && dat_out_opc == VH_DAT_COMP_DATA;

  // Requests still open by requester and txnid, with their opcode
  logic [4:0] open_opc[int];
  // Snoops sent by target and htid, with their opcode
  logic [3:0] snoop_opc[int];
  logic fwd_snoop_answered_without;
  logic upgrade_comp;
  logic upgrade_data;
  logic excl_store_ok;
  logic excl_store_fail;
  logic atomic_poison;
  int axi_reads;
  int axi_writes;

  always @(posedge clk) begin
    fwd_snoop_answered_without <= 1'b0;
    upgrade_comp <= 1'b0;
    upgrade_data <= 1'b0;
    excl_store_ok <= 1'b0;
    excl_store_fail <= 1'b0;
    atomic_poison <= 1'b0;
    if (!tif.rst_n) begin
      open_opc.delete();
      snoop_opc.delete();
      axi_reads  <= 0;
      axi_writes <= 0;
    end else begin
      if (req) open_opc[{req_src, req_txnid}] = req_opc;
      if (snp) snoop_opc[{snp_tgt, snp_htid}] = snp_opc;
      if (snp_resp && snoop_opc.exists({rsp_in_src, rsp_in_htid})) begin
        if ((snoop_opc[{rsp_in_src, rsp_in_htid}] == VH_SNP_SHARED_FWD ||
             snoop_opc[{rsp_in_src, rsp_in_htid}] == VH_SNP_UNIQUE_FWD) &&
            !tif.rsp_in_flit[VH_RSP_FWD_BIT])
          fwd_snoop_answered_without <= 1'b1;
        snoop_opc.delete({rsp_in_src, rsp_in_htid});
      end
      if (rsp_out && open_opc.exists({rsp_out_tgt, rsp_out_txnid})) begin
        if (open_opc[{rsp_out_tgt, rsp_out_txnid}] == VH_REQ_UPGRADE && rsp_out_opc == VH_RSP_COMP)
          upgrade_comp <= 1'b1;
        if (open_opc[{rsp_out_tgt, rsp_out_txnid}] == VH_REQ_EXCL_STORE &&
            rsp_out_opc == VH_RSP_COMP)
          if (rsp_out_err == VH_ERR_EXOK) excl_store_ok <= 1'b1;
          else if (rsp_out_err == VH_ERR_EXFAIL) excl_store_fail <= 1'b1;
      end
      if (dat_out && open_opc.exists({dat_out_tgt, dat_out_txnid})) begin
        if (open_opc[{dat_out_tgt, dat_out_txnid}] == VH_REQ_UPGRADE) upgrade_data <= 1'b1;
        if (open_opc[{dat_out_tgt, dat_out_txnid}] >= VH_REQ_ATOM_ADD &&
            dat_out_err == VH_ERR_OK && dat_out_poison[0])
          atomic_poison <= 1'b1;
      end
      axi_reads <= axi_reads + int'(tif.axi_arvalid && tif.axi_arready) -
          int'(tif.axi_rvalid && tif.axi_rready && tif.axi_rlast);
      axi_writes <= axi_writes + int'(tif.axi_awvalid && tif.axi_awready) -
          int'(tif.axi_bvalid && tif.axi_bready);
    end
  end

  // Register reads that show an event class was raised
  logic apb_read;
  logic [31:0] class_seen;
  logic log_overflow;
  assign apb_read = tif.rst_n && tif.apb_psel && tif.apb_penable && tif.apb_pready &&
      !tif.apb_pwrite && !tif.apb_pslverr;
  always_comb begin
    class_seen = '0;
    if (apb_read && tif.apb_paddr == VH_REG_RAS_STATUS) class_seen = tif.apb_prdata;
    for (int c = 0; c < 32; c++)
    if (apb_read && tif.apb_paddr == VH_REG_ERR_CNT_BASE + 12'(4 * c) && tif.apb_prdata != 0)
      class_seen[c] = 1'b1;
  end
  assign log_overflow = apb_read && tif.apb_paddr == VH_REG_RAS_LOG_CTRL && tif.apb_prdata[8];

  `define VH_CP(name, cond) name: cover property (@(posedge clk) (cond));
  // The APB model takes a read as done when it sees PREADY after the falling edge, and a
  // test may stop before the rising edge that ends the transfer, so these sample there
  `define VH_CP_APB(name, cond) name: cover property (@(negedge clk) (cond));

  // Requests
  `VH_CP(cp_req_read_shared, req && req_opc == VH_REQ_RD_SHARED)
  `VH_CP(cp_req_read_unique, req && req_opc == VH_REQ_RD_UNIQUE)
  `VH_CP(cp_req_upgrade, req && req_opc == VH_REQ_UPGRADE)
  `VH_CP(cp_req_writeback_dirty, req && req_opc == VH_REQ_WB_DIRTY)
  `VH_CP(cp_req_writeback_clean, req && req_opc == VH_REQ_WB_CLEAN)
  `VH_CP(cp_req_evict, req && req_opc == VH_REQ_EVICT)
  `VH_CP(cp_req_clean_shared, req && req_opc == VH_REQ_CLEAN_SHARED)
  `VH_CP(cp_req_make_invalid, req && req_opc == VH_REQ_MAKE_INVALID)
  `VH_CP(cp_req_read_nosnp, req && req_opc == VH_REQ_RD_NOSNP)
  `VH_CP(cp_req_write_nosnp_full, req && req_opc == VH_REQ_WR_NOSNP_FULL)
  `VH_CP(cp_req_write_nosnp_partial, req && req_opc == VH_REQ_WR_NOSNP_PTL)
  `VH_CP(cp_req_excl_load, req && req_opc == VH_REQ_EXCL_LOAD)
  `VH_CP(cp_req_excl_store, req && req_opc == VH_REQ_EXCL_STORE)
  `VH_CP(cp_req_prefetch, req && req_opc == VH_REQ_PREFETCH)
  `VH_CP(cp_req_atomic_add, req && req_opc == VH_REQ_ATOM_ADD)
  `VH_CP(cp_req_atomic_swap, req && req_opc == VH_REQ_ATOM_SWAP)
  `VH_CP(cp_req_atomic_cas, req && req_opc == VH_REQ_ATOM_CAS)
  `VH_CP(cp_req_atomic_smin, req && req_opc == VH_REQ_ATOM_SMIN)
  `VH_CP(cp_req_atomic_smax, req && req_opc == VH_REQ_ATOM_SMAX)
  `VH_CP(cp_req_atomic_umin, req && req_opc == VH_REQ_ATOM_UMIN)
  `VH_CP(cp_req_atomic_umax, req && req_opc == VH_REQ_ATOM_UMAX)
  `VH_CP(cp_upgrade_listed, upgrade_comp)
  `VH_CP(cp_upgrade_unlisted, upgrade_data)
  `VH_CP(cp_excl_store_pass, excl_store_ok)
  `VH_CP(cp_excl_store_fail, excl_store_fail)
  `VH_CP(cp_atomic_poisoned, atomic_poison)

  // Snoops and their answers
  `VH_CP(cp_snp_shared_fwd, snp && snp_opc == VH_SNP_SHARED_FWD)
  `VH_CP(cp_snp_unique_fwd, snp && snp_opc == VH_SNP_UNIQUE_FWD)
  `VH_CP(cp_snp_unique, snp && snp_opc == VH_SNP_UNIQUE)
  `VH_CP(cp_snp_clean_shared, snp && snp_opc == VH_SNP_CLEAN_SHARED)
  `VH_CP(cp_snp_make_invalid, snp && snp_opc == VH_SNP_MAKE_INVALID)
  `VH_CP(cp_snp_once, snp && snp_opc == VH_SNP_ONCE)
  `VH_CP(cp_snp_clean_invalid, snp && snp_opc == VH_SNP_CLEAN_INVALID)
  `VH_CP(cp_snpresp_i, snp_resp && rsp_in_state == VH_ST_I)
  `VH_CP(cp_snpresp_sc, snp_resp && rsp_in_state == VH_ST_SC)
  `VH_CP(cp_snpresp_uc, snp_resp && rsp_in_state == VH_ST_UC)
  `VH_CP(cp_snpresp_sd, snp_resp && rsp_in_state == VH_ST_SD)
  `VH_CP(cp_snpresp_fwd, snp_resp && tif.rsp_in_flit[VH_RSP_FWD_BIT])
  `VH_CP(cp_snpresp_dhome, snp_resp && tif.rsp_in_flit[VH_RSP_DHOME_BIT])
  `VH_CP(cp_snpresp_pdirty, snp_resp && tif.rsp_in_flit[VH_RSP_PDIRTY_BIT])
  `VH_CP(cp_snpresp_wbpend, snp_resp && tif.rsp_in_flit[VH_RSP_WBPEND_BIT])
  `VH_CP(cp_snpresp_fwd_and_home,
         snp_resp && tif.rsp_in_flit[VH_RSP_FWD_BIT] && tif.rsp_in_flit[VH_RSP_DHOME_BIT])
  `VH_CP(cp_fwd_snoop_not_forwarded, fwd_snoop_answered_without)
  `VH_CP(
      cp_wrdata_inval,
      tif.rst_n && tif.dat_in_valid && dat_in_opc == VH_DAT_WR_DATA && tif.dat_in_flit[VH_DAT_INVAL_BIT])

  // Retry, grants and decline
  `VH_CP(cp_retry_qos0, rsp_out && rsp_out_opc == VH_RSP_RETRY_ACK && rsp_out_qos == 2'd0)
  `VH_CP(cp_retry_qos1, rsp_out && rsp_out_opc == VH_RSP_RETRY_ACK && rsp_out_qos == 2'd1)
  `VH_CP(cp_retry_qos2, rsp_out && rsp_out_opc == VH_RSP_RETRY_ACK && rsp_out_qos == 2'd2)
  `VH_CP(cp_retry_qos3, rsp_out && rsp_out_opc == VH_RSP_RETRY_ACK && rsp_out_qos == 2'd3)
  `VH_CP(cp_pcrd_grant, rsp_out && rsp_out_opc == VH_RSP_PCRD_GRANT)
  `VH_CP(cp_declined, rsp_out && rsp_out_opc == VH_RSP_DECLINED)
  `VH_CP(cp_comp_derr, rsp_out && rsp_out_opc == VH_RSP_COMP && rsp_out_err == VH_ERR_DERR)
  `VH_CP(cp_compdata_derr, dat_out && dat_out_err == VH_ERR_DERR)

  // AXI
  `VH_CP(cp_axi_reads_max, axi_reads == AXI_READS)
  `VH_CP(cp_axi_writes_max, axi_writes == AXI_WRITES)
  `VH_CP(cp_axi_rerr, tif.axi_rvalid && tif.axi_rready && tif.axi_rresp[1])
  `VH_CP(cp_axi_berr, tif.axi_bvalid && tif.axi_bready && tif.axi_bresp[1])

  // RAS event classes, seen in RAS_STATUS or ERR_CNT reads
  `VH_CP_APB(cp_ras_unknown_opc, class_seen[0])
  `VH_CP_APB(cp_ras_bad_size, class_seen[1])
  `VH_CP_APB(cp_ras_wrong_slice, class_seen[2])
  `VH_CP_APB(cp_ras_bad_src_kind, class_seen[3])
  `VH_CP_APB(cp_ras_bad_node, class_seen[4])
  `VH_CP_APB(cp_ras_no_credit, class_seen[5])
  `VH_CP_APB(cp_ras_snp_in, class_seen[6])
  `VH_CP_APB(cp_ras_rsp_stray, class_seen[7])
  `VH_CP_APB(cp_ras_ack_stray, class_seen[8])
  `VH_CP_APB(cp_ras_dat_stray, class_seen[9])
  `VH_CP_APB(cp_ras_trk_timeout, class_seen[10])
  `VH_CP_APB(cp_ras_wb_unlisted, class_seen[11])
  `VH_CP_APB(cp_ras_late_grant, class_seen[12])
  `VH_CP_APB(cp_ras_grant_reclaim, class_seen[13])
  `VH_CP_APB(cp_ras_sf_ce, class_seen[14])
  `VH_CP_APB(cp_ras_sf_ue_state, class_seen[15])
  `VH_CP_APB(cp_ras_sf_ue_tag, class_seen[16])
  `VH_CP_APB(cp_ras_llt_ce, class_seen[17])
  `VH_CP_APB(cp_ras_llt_ue, class_seen[18])
  `VH_CP_APB(cp_ras_lld_ce, class_seen[19])
  `VH_CP_APB(cp_ras_lld_ue, class_seen[20])
  `VH_CP_APB(cp_ras_axi_rerr, class_seen[21])
  `VH_CP_APB(cp_ras_axi_berr, class_seen[22])
  `VH_CP_APB(cp_ras_axi_late, class_seen[23])
  `VH_CP_APB(cp_ras_buf_ce, class_seen[24])
  `VH_CP_APB(cp_ras_buf_ue, class_seen[25])
  `VH_CP_APB(cp_ras_bi_timeout, class_seen[26])
  `VH_CP_APB(cp_ras_wq_ecc, class_seen[27])
  `VH_CP_APB(cp_ras_repl_ecc, class_seen[28])
  `VH_CP_APB(cp_ras_uncontained, class_seen[29])
  `VH_CP_APB(cp_ras_log_overflow, log_overflow)
  `VH_CP(cp_irq, tif.rst_n && tif.irq)

  `undef VH_CP
  `undef VH_CP_APB
endmodule
