// Error events of the memory interface. R errors and dropped beats are logged a cycle after
// the beat, once the line has been read from our own copy of the address rows. A beat that the
// return queue drops is logged in the same way, and R is held in that cycle so that the two
// never meet. An uncontained event follows each B error one cycle later, so both get logged.
`include "vh_widths.vh"

module vh_mem_ev (
    input wire clk,
    input wire rst_n,
    input wire row_we,
    input wire [`VH_MEM_ROW_W-1:0] row_waddr,
    input wire [`VH_LINE_W-1:0] row_wdata,
    input wire r_take,
    input wire r_known,
    input wire r_drop,
    input wire [`VH_MEM_ROW_W-1:0] r_row,
    input wire [`VH_TRK_W-1:0] r_trk,
    input wire [`VH_AXI_ID_W-1:0] axi_rid,
    input wire [`VH_AXI_RESP_W-1:0] axi_rresp,
    input wire axi_rlast,
    output wire [`VH_LINE_W-1:0] r_line_s1,
    input wire q_drop,
    input wire [`VH_TRK_W-1:0] q_trk,
    input wire [`VH_AXI_ID_W-1:0] q_rid,
    input wire [`VH_AXI_RESP_W-1:0] q_rresp,
    input wire q_beat,
    input wire q_served,
    input wire [`VH_LINE_W-1:0] q_line,
    input wire wq_ev_valid,
    input wire [`VH_EV_W-1:0] wq_ev_class,
    input wire [`VH_PA_W-1:0] wq_ev_addr,
    input wire [`VH_EV_INFO_W-1:0] wq_ev_info,
    input wire [`VH_EV_N-1:0] wq_ev_cnt,
    output reg mem_ev_valid,
    output reg [`VH_EV_W-1:0] mem_ev_class,
    output reg [`VH_PA_W-1:0] mem_ev_addr,
    output reg [`VH_NODE_W-1:0] mem_ev_node,
    output reg [`VH_EV_INFO_W-1:0] mem_ev_info,
    output reg [`VH_EV_N-1:0] mem_ev_cnt
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  // R events
  reg r_error_s1;
  reg r_late_s1;
  reg r_known_s1;
  reg [VH_EV_INFO_W-1:0] r_info_s1;
  reg q_late_s1;
  reg [VH_PA_W-1:0] q_addr_s1;
  reg [VH_EV_INFO_W-1:0] q_info_s1;

  vh_ram_1r1w #(
      .DEPTH(VH_MEM_ROW_N),
      .WIDTH(VH_LINE_W)
  ) u_ev_rows (
      .clk(clk),
      .ram_re(r_take && r_known),
      .ram_raddr(r_row),
      .ram_rdata(r_line_s1),
      .ram_we(row_we),
      .ram_waddr(row_waddr),
      .ram_wdata(row_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_error_s1 <= 1'b0;
      r_late_s1  <= 1'b0;
      q_late_s1  <= 1'b0;
    end else begin
      r_error_s1 <= r_take && axi_rresp[1];
      r_late_s1  <= r_take && r_drop;
      q_late_s1  <= q_drop;
    end
  end

  always @(posedge clk) begin
    r_known_s1 <= r_known;
    r_info_s1  <= {r_trk, axi_rid, axi_rresp, axi_rlast, 1'b0};
    q_addr_s1  <= {q_line, {VH_LINE_LSB{1'b0}}};
    q_info_s1  <= {q_trk, q_rid, q_rresp, q_beat, q_served};
  end

  wire [VH_PA_W-1:0] r_addr_s1 = r_known_s1 ? {r_line_s1, {VH_LINE_LSB{1'b0}}} : {VH_PA_W{1'b0}};

  // Merge with the write queue
  reg uncontained_pending;
  reg [VH_PA_W-1:0] uncontained_addr;
  reg [VH_EV_INFO_W-1:0] uncontained_info;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncontained_pending <= 1'b0;
      mem_ev_valid <= 1'b0;
      mem_ev_cnt <= {VH_EV_N{1'b0}};
    end else begin
      uncontained_pending <= wq_ev_cnt[VH_EV_AXI_BERR];
      mem_ev_valid <= uncontained_pending || wq_ev_valid || r_error_s1 || r_late_s1 || q_late_s1;
      mem_ev_cnt <= wq_ev_cnt;
      mem_ev_cnt[VH_EV_UNCONTAINED] <= uncontained_pending;
      mem_ev_cnt[VH_EV_AXI_RERR] <= r_error_s1;
      mem_ev_cnt[VH_EV_AXI_LATE] <= r_late_s1 || q_late_s1;
    end
  end

  always @(posedge clk) begin
    if (wq_ev_cnt[VH_EV_AXI_BERR]) begin
      uncontained_addr <= wq_ev_addr;
      uncontained_info <= wq_ev_info;
    end
    mem_ev_node <= {VH_NODE_W{1'b0}};
    if (uncontained_pending) begin
      mem_ev_class <= VH_EV_UNCONTAINED;
      mem_ev_addr  <= uncontained_addr;
      mem_ev_info  <= uncontained_info;
    end else if (wq_ev_valid) begin
      mem_ev_class <= wq_ev_class;
      mem_ev_addr  <= wq_ev_addr;
      mem_ev_info  <= wq_ev_info;
    end else if (q_late_s1) begin
      mem_ev_class <= VH_EV_AXI_LATE;
      mem_ev_addr  <= q_addr_s1;
      mem_ev_info  <= q_info_s1;
    end else begin
      // A dropped beat with an error response is counted in both classes and logged as late
      mem_ev_class <= r_late_s1 ? VH_EV_AXI_LATE : VH_EV_AXI_RERR;
      mem_ev_addr  <= r_addr_s1;
      mem_ev_info  <= r_info_s1;
    end
  end

endmodule
