// Snoop send side: one round-robin pick per cycle over the job slots that have a core to
// snoop, the lowest such core of the picked slot, and the egress register. The job payload
// RAM is written when a job starts and read with the pick, so its data arrives with the
// egress register. A snoop whose target is fenced while it waits there is dropped.
`include "vh_widths.vh"

module vh_snp_send (
    input wire clk,
    input wire rst_n,

    input wire [`VH_NODE_W-1:0] strap_node_id,

    // Job payloads
    input wire                     dir_p4_snp_valid,
    // The back-invalidation bit of a tracker job is always 0
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `VH_HTID_W-1:0] dir_p4_snp_htid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_SNP_OPC_W-1:0] dir_p4_snp_opc,
    input wire [   `VH_LINE_W-1:0] dir_p4_snp_line,
    input wire [   `VH_NODE_W-1:0] dir_p4_snp_fwd_node,
    input wire [    `VH_TXN_W-1:0] dir_p4_snp_fwd_txnid,
    input wire                     sf_job_take,
    input wire [     `VH_BI_W-1:0] sf_snp_job_bi,
    input wire [    `VH_GEN_W-1:0] sf_snp_job_gen,
    input wire [   `VH_LINE_W-1:0] sf_snp_job_line,

    // Pick over the job table
    input  wire [`VH_TRK_N+`VH_BI_N-1:0] slot_sendable,
    input  wire [        `VH_CORE_N-1:0] send_vec,
    input  wire [          `VH_RQ_N-1:0] fence_nodes,
    output wire                          send_take,
    output wire [`VH_TRK_N+`VH_BI_N-1:0] send_onehot,
    output wire [        `VH_CORE_N-1:0] send_bit,
    output wire                          send_more,

    // Egress
    output wire                 snp_egr_valid,
    output wire [`VH_SNP_W-1:0] snp_egr_flit,
    input  wire                 egr_snp_ready,

    output reg snp_perf_sent
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  localparam SLOT_N = VH_TRK_N + VH_BI_N;
  localparam SLOT_W = 7;
  localparam [SLOT_W-1:0] BI_BASE = VH_TRK_N[SLOT_W-1:0];
  localparam VEC_W = VH_CORE_N;
  localparam PAYLOAD_W = VH_SNP_OPC_W + VH_LINE_W + VH_NODE_W + VH_TXN_W + VH_GEN_W;

  // Job payload, read when a snoop of the job is picked
  wire [PAYLOAD_W-1:0] payload_rdata;

  // Send pick
  wire                 s1_ready;
  wire [   SLOT_W-1:0] send_slot;
  wire                 send_any;
  wire [VH_CORE_W-1:0] send_target;

  reg                  s1_valid;
  reg  [   SLOT_W-1:0] s1_slot;
  reg  [VH_CORE_W-1:0] s1_target;
  wire                 s1_drop;

  vh_rr_arb #(
      .N (SLOT_N),
      .IW(SLOT_W)
  ) u_send_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (slot_sendable),
      .arb_take   (send_take),
      .arb_gnt    (send_onehot),
      .arb_gnt_idx(send_slot),
      .arb_any    (send_any)
  );

  assign s1_ready  = !s1_valid || egr_snp_ready || s1_drop;
  assign send_take = send_any && s1_ready;

  // The arbiter only offers slots with a snoop to send, so the vector is never empty
  /* verilator lint_off PINCONNECTEMPTY */
  vh_ffs #(
      .N (VEC_W),
      .IW(VH_CORE_W)
  ) u_send_ffs (
      .ffs_in    (send_vec),
      .ffs_onehot(send_bit),
      .ffs_idx   (send_target),
      .ffs_any   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign send_more = |(send_vec & ~send_bit);

  wire [SLOT_W-1:0] payload_waddr = dir_p4_snp_valid ? {1'b0, dir_p4_snp_htid[VH_TRK_W-1:0]} :
      BI_BASE + {{(SLOT_W - VH_BI_W) {1'b0}}, sf_snp_job_bi};
  wire [PAYLOAD_W-1:0] payload_wdata = dir_p4_snp_valid ? {
    dir_p4_snp_opc,
    dir_p4_snp_line,
    dir_p4_snp_fwd_node,
    dir_p4_snp_fwd_txnid,
    dir_p4_snp_htid[VH_HTID_GEN_LSB+:VH_GEN_W]
  } : {
    VH_SNP_CLEAN_INVALID, sf_snp_job_line, {(VH_NODE_W + VH_TXN_W) {1'b0}}, sf_snp_job_gen
  };

  vh_ram_1r1w #(
      .DEPTH(SLOT_N),
      .WIDTH(PAYLOAD_W)
  ) u_payload (
      .clk      (clk),
      .ram_re   (send_take),
      .ram_raddr(send_slot),
      .ram_rdata(payload_rdata),
      .ram_we   (dir_p4_snp_valid || sf_job_take),
      .ram_waddr(payload_waddr),
      .ram_wdata(payload_wdata)
  );

  // Egress stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (s1_ready) s1_valid <= send_take;
  end

  always @(posedge clk) begin
    if (send_take) begin
      s1_slot   <= send_slot;
      s1_target <= send_target;
    end
  end

  wire                    s1_bi = s1_slot[SLOT_W-1];
  wire [VH_SNP_OPC_W-1:0] s1_opc;
  wire [   VH_LINE_W-1:0] s1_line;
  wire [   VH_NODE_W-1:0] s1_fwd_node;
  wire [    VH_TXN_W-1:0] s1_fwd_txnid;
  wire [    VH_GEN_W-1:0] s1_gen;
  wire [   VH_HTID_W-1:0] s1_htid;

  assign s1_opc = payload_rdata[PAYLOAD_W-1-:VH_SNP_OPC_W];
  assign s1_line = payload_rdata[VH_NODE_W+VH_TXN_W+VH_GEN_W+:VH_LINE_W];
  assign s1_fwd_node = payload_rdata[VH_TXN_W+VH_GEN_W+:VH_NODE_W];
  assign s1_fwd_txnid = payload_rdata[VH_GEN_W+:VH_TXN_W];
  assign s1_gen = payload_rdata[0+:VH_GEN_W];
  assign s1_htid = s1_bi ? {1'b1, s1_gen, 3'b000, s1_slot[VH_BI_W-1:0]} :
      {1'b0, s1_gen, s1_slot[VH_TRK_W-1:0]};

  assign s1_drop = s1_valid && fence_nodes[{1'b0, s1_target}];
  assign snp_egr_valid = s1_valid && !s1_drop;
  assign snp_egr_flit[VH_SNP_OPC_LSB+:VH_SNP_OPC_W] = s1_opc;
  assign snp_egr_flit[VH_SNP_SRC_LSB+:VH_NODE_W] = strap_node_id;
  assign snp_egr_flit[VH_SNP_TGT_LSB+:VH_NODE_W] = {{(VH_NODE_W - VH_CORE_W) {1'b0}}, s1_target};
  assign snp_egr_flit[VH_SNP_HTID_LSB+:VH_HTID_W] = s1_htid;
  assign snp_egr_flit[VH_SNP_LINE_LSB+:VH_LINE_W] = s1_line;
  assign snp_egr_flit[VH_SNP_FWDN_LSB+:VH_NODE_W] = s1_fwd_node;
  assign snp_egr_flit[VH_SNP_FWDT_LSB+:VH_TXN_W] = s1_fwd_txnid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snp_perf_sent <= 1'b0;
    else snp_perf_sent <= snp_egr_valid && egr_snp_ready;
  end

endmodule
