// Data side of the memory write queue: the coded line RAM, the W beat fetch from that RAM or
// a line buffer at one beat per cycle, the decode, and the W FIFO. An LLC-sourced write is
// filled into the RAM by the LLC return, and a buffer-sourced one is copied in as its beats
// pass to the W FIFO, so a failed write of either kind keeps its line. The RAM also answers
// restore reads and serve reads, which go ahead of W fetches.
`include "vh_widths.vh"

module vh_mem_wd (
    input wire clk,
    input wire rst_n,
    input wire order_valid,
    input wire [`VH_WQ_SLOT_W-1:0] order_slot,
    output wire order_ready,
    input wire order_from_ram,
    input wire [`VH_BUF_W-1:0] order_buffer,
    output wire [`VH_BEAT_W-1:0] axi_wdata,
    output wire [`VH_BE_W-1:0] axi_wstrb,
    output wire axi_wlast,
    output wire [`VH_AXI_USER_W-1:0] axi_wuser,
    output wire axi_wvalid,
    input wire axi_wready,
    input wire lld_rtn_valid,
    input wire [`VH_DST_W-1:0] lld_rtn_dst,
    // Write-queue returns name a slot in the low bits of the index
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_BUF_W-1:0] lld_rtn_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire lld_rtn_beat,
    input wire [`VH_BEAT_W-1:0] lld_rtn_data,
    input wire [`VH_PSN_W-1:0] lld_rtn_poison,
    input wire dbuf_mem_rd_ready,
    input wire [`VH_BEAT_W-1:0] dbuf_rd_data,
    input wire [`VH_PSN_W-1:0] dbuf_rd_poison,
    input wire lld_mem_rd_valid,
    input wire [`VH_WQ_SLOT_W-1:0] lld_mem_rd_slot,
    input wire lld_mem_rd_beat,
    input wire serve_read_valid,
    input wire [`VH_WQ_SLOT_W-1:0] serve_read_slot,
    input wire serve_read_beat,
    output wire mem_dbuf_rd_valid,
    output wire [`VH_BUF_W-1:0] mem_dbuf_rd_buf,
    output wire mem_dbuf_rd_beat,
    output wire mem_lld_rd_ready,
    output reg mem_lld_rd_rvalid,
    output reg [`VH_BEAT_W-1:0] mem_lld_rd_data,
    output wire [`VH_PSN_W-1:0] mem_lld_rd_poison,
    output wire serve_read_ready,
    output reg serve_rdata_valid,
    output wire [`VH_BEAT_W-1:0] serve_rdata,
    output wire ecc_valid,
    output wire [`VH_WQ_SLOT_W-1:0] ecc_slot,
    output wire ecc_ue,
    output wire [`VH_CHUNK_INDEX_W-1:0] ecc_chunk,
    output wire [`VH_ECC_W-1:0] ecc_syndrome
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOT_N = VH_WQ_SLOT_N;
  localparam SLOT_W = VH_WQ_SLOT_W;

  localparam W_FIFO_DEPTH = 4;
  localparam W_FIFO_AW = 2;
  localparam W_FIFO_W = VH_BEAT_W + VH_PSN_W + 1;

  // Buffer beats waiting for the RAM write port
  localparam COPY_DEPTH = 3;
  localparam COPY_AW = 2;
  localparam COPY_W = SLOT_W + 1 + VH_BEAT_W + VH_PSN_W;

  // RAM read users
  localparam RAM_USER_W = 2;
  localparam [RAM_USER_W-1:0] USER_WRITE = 2'd0;
  localparam [RAM_USER_W-1:0] USER_RESTORE = 2'd1;
  localparam [RAM_USER_W-1:0] USER_SERVE = 2'd2;

  // W data fetch, one beat per cycle from the data RAM or the line buffer
  reg w_beat;
  reg [1:0] w_in_flight;
  wire [W_FIFO_AW:0] w_level;
  wire [W_FIFO_AW:0] w_room = W_FIFO_DEPTH[W_FIFO_AW:0] - w_level - {{W_FIFO_AW{1'b0}}, w_in_flight[0]}
      - {{W_FIFO_AW{1'b0}}, w_in_flight[1]};
  wire copy_room;
  wire w_want = order_valid && (w_room != {(W_FIFO_AW + 1) {1'b0}}) && (order_from_ram || copy_room);
  wire ram_free_for_write = !lld_mem_rd_valid && !serve_read_valid;
  wire w_issue = w_want && (order_from_ram ? ram_free_for_write : dbuf_mem_rd_ready);
  assign order_ready = w_issue && w_beat;

  assign mem_dbuf_rd_valid = w_want && !order_from_ram;
  assign mem_dbuf_rd_buf = order_buffer;
  assign mem_dbuf_rd_beat = w_beat;

  // Data RAM. Restore and serve reads wait while a buffer beat is queued for the RAM, because
  // it may be part of the failed line they read.
  wire copy_queued;
  wire lld_read = lld_mem_rd_valid && !copy_queued;
  wire serve_read = serve_read_valid && !lld_mem_rd_valid && !copy_queued;
  wire ram_re = lld_read || serve_read || (w_issue && order_from_ram);
  wire [SLOT_W-1:0] ram_rslot = lld_mem_rd_valid ? lld_mem_rd_slot : serve_read_valid ? serve_read_slot : order_slot;
  wire ram_rbeat = lld_mem_rd_valid ? lld_mem_rd_beat : serve_read_valid ? serve_read_beat : w_beat;
  wire [RAM_USER_W-1:0] ram_user = lld_mem_rd_valid ? USER_RESTORE : serve_read_valid ? USER_SERVE : USER_WRITE;
  assign mem_lld_rd_ready = !copy_queued;
  assign serve_read_ready = !lld_mem_rd_valid && !copy_queued;

  wire [VH_BEAT_CW-1:0] ram_wdata;
  wire [VH_BEAT_CW-1:0] ram_rdata;

  // RAM write port: LLC returns, then queued buffer beats, then the buffer beat of this cycle
  wire lld_we = lld_rtn_valid && (lld_rtn_dst == VH_DST_WQ);
  wire copy_in;
  wire [SLOT_W-1:0] copy_in_slot;
  wire copy_in_beat;
  wire [COPY_W-1:0] copy_head;
  wire [COPY_AW:0] copy_level;
  wire copy_direct = copy_in && !lld_we && !copy_queued;
  wire copy_push = copy_in && (lld_we || copy_queued);
  wire copy_pop = copy_queued && !lld_we;

  wire [VH_BEAT_W-1:0] copy_data = copy_queued ? copy_head[VH_BEAT_W-1:0] : dbuf_rd_data;
  wire [VH_PSN_W-1:0] copy_poison = copy_queued ? copy_head[VH_BEAT_W+:VH_PSN_W] : dbuf_rd_poison;
  wire [SLOT_W:0] copy_addr = copy_queued ? copy_head[COPY_W-1-:SLOT_W+1] : {copy_in_slot, copy_in_beat};

  wire ram_we = lld_we || copy_pop || copy_direct;
  wire [SLOT_W:0] ram_waddr = lld_we ? {lld_rtn_idx[SLOT_W-1:0], lld_rtn_beat} : copy_addr;

  vh_secded_beat_enc u_enc (
      .beat_data_i  (lld_we ? lld_rtn_data : copy_data),
      .beat_poison_i(lld_we ? lld_rtn_poison : copy_poison),
      .beat_coded_o (ram_wdata)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire copy_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  vh_fifo #(
      .W(COPY_W),
      .DEPTH(COPY_DEPTH)
  ) u_copy_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(copy_push),
      .fifo_in_ready(copy_in_ready),
      .fifo_in_data({copy_in_slot, copy_in_beat, dbuf_rd_poison, dbuf_rd_data}),
      .fifo_out_valid(copy_queued),
      .fifo_out_ready(copy_pop),
      .fifo_out_data(copy_head),
      .fifo_level(copy_level)
  );

  vh_ram_1r1w #(
      .DEPTH(2 * SLOT_N),
      .WIDTH(VH_BEAT_CW)
  ) u_data (
      .clk(clk),
      .ram_re(ram_re),
      .ram_raddr({ram_rslot, ram_rbeat}),
      .ram_rdata(ram_rdata),
      .ram_we(ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= 1'b0;
      w_in_flight <= 2'b00;
    end else begin
      if (w_issue) w_beat <= !w_beat;
      w_in_flight <= {w_in_flight[0], w_issue};
    end
  end

  // Stage 1 tags go with the RAM output and stage 2 tags with the registered result
  reg read_valid_s1;
  reg [RAM_USER_W-1:0] read_user_s1;
  reg read_beat_s1;
  reg [SLOT_W-1:0] read_slot_s1;
  reg buffer_read_s1;
  reg [SLOT_W-1:0] buffer_slot_s1;
  reg read_valid_s2;
  reg [RAM_USER_W-1:0] read_user_s2;
  reg read_beat_s2;
  reg buffer_read_s2;
  reg [SLOT_W-1:0] buffer_slot_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1  <= 1'b0;
      buffer_read_s1 <= 1'b0;
      read_valid_s2  <= 1'b0;
      buffer_read_s2 <= 1'b0;
    end else begin
      read_valid_s1  <= ram_re;
      buffer_read_s1 <= w_issue && !order_from_ram;
      read_valid_s2  <= read_valid_s1;
      buffer_read_s2 <= buffer_read_s1;
    end
  end

  always @(posedge clk) begin
    read_user_s1   <= ram_user;
    read_beat_s1   <= (w_issue && !order_from_ram) ? w_beat : ram_rbeat;
    read_slot_s1   <= ram_rslot;
    buffer_slot_s1 <= order_slot;
    read_user_s2   <= read_user_s1;
    read_beat_s2   <= read_beat_s1;
    buffer_slot_s2 <= buffer_slot_s1;
  end

  // Buffer beats to copy into the RAM, with room kept for every beat already fetched
  assign copy_in = buffer_read_s2;
  assign copy_in_slot = buffer_slot_s2;
  assign copy_in_beat = read_beat_s2;
  assign copy_room = ({1'b0, copy_level} + {3'b000, buffer_read_s1} + {3'b000, buffer_read_s2}) <
      COPY_DEPTH[COPY_AW+1:0];

  // Decode
  wire [VH_BEAT_W-1:0] decode_data;
  wire [VH_PSN_W-1:0] decode_poison;
  wire [VH_CHUNK_N-1:0] decode_ce;
  wire [VH_CHUNK_N-1:0] decode_ue;
  wire [VH_PSN_W-1:0] decode_poison_stored;
  wire [VH_CHUNK_N*VH_ECC_W-1:0] decode_syndrome;

  vh_secded_beat_dec u_dec (
      .beat_coded_i(ram_rdata),
      .beat_data_o(decode_data),
      .beat_poison_o(decode_poison_stored),
      .beat_ce_o(decode_ce),
      .beat_ue_o(decode_ue),
      .beat_syndrome_o(decode_syndrome)
  );
  assign decode_poison = decode_poison_stored | decode_ue;

  reg [VH_BEAT_W-1:0] read_data_s2;
  reg [ VH_PSN_W-1:0] read_poison_s2;
  always @(posedge clk) begin
    read_data_s2   <= decode_data;
    read_poison_s2 <= decode_poison;
  end

  // Restore and serve reads are returned with every chunk poisoned
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_lld_rd_rvalid <= 1'b0;
      serve_rdata_valid <= 1'b0;
    end else begin
      mem_lld_rd_rvalid <= read_valid_s1 && (read_user_s1 == USER_RESTORE);
      serve_rdata_valid <= read_valid_s1 && (read_user_s1 == USER_SERVE);
    end
  end

  always @(posedge clk) mem_lld_rd_data <= decode_data;
  assign mem_lld_rd_poison = {VH_PSN_W{1'b1}};
  assign serve_rdata = read_data_s2;

  // W FIFO
  wire w_push_from_ram = read_valid_s2 && (read_user_s2 == USER_WRITE);
  wire w_push = w_push_from_ram || buffer_read_s2;
  wire [W_FIFO_W-1:0] w_entry = w_push_from_ram ? {read_beat_s2, read_poison_s2, read_data_s2}
                                        : {read_beat_s2, dbuf_rd_poison, dbuf_rd_data};
  wire [W_FIFO_W-1:0] w_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire w_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  vh_fifo #(
      .W(W_FIFO_W),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(w_push),
      .fifo_in_ready(w_in_ready),
      .fifo_in_data(w_entry),
      .fifo_out_valid(axi_wvalid),
      .fifo_out_ready(axi_wready),
      .fifo_out_data(w_head),
      .fifo_level(w_level)
  );

  assign axi_wdata = w_head[VH_BEAT_W-1:0];
  assign axi_wuser = w_head[VH_BEAT_W+:VH_PSN_W];
  assign axi_wlast = w_head[W_FIFO_W-1];
  assign axi_wstrb = {VH_BE_W{1'b1}};

  // Data RAM errors, reported with the first bad chunk
  assign ecc_valid = read_valid_s1 && ((|decode_ce) || (|decode_ue));
  assign ecc_slot = read_slot_s1;
  assign ecc_ue = |decode_ue;

  reg [VH_CHUNK_INDEX_W-1:0] event_chunk;
  reg event_chunk_found;
  always @* begin : first_bad_chunk
    integer k;
    event_chunk = {VH_CHUNK_INDEX_W{1'b0}};
    event_chunk_found = 1'b0;
    for (k = 0; k < VH_CHUNK_N; k = k + 1) begin
      if (!event_chunk_found && (decode_ce[k] || decode_ue[k])) begin
        event_chunk = k[VH_CHUNK_INDEX_W-1:0];
        event_chunk_found = 1'b1;
      end
    end
  end

  assign ecc_chunk = event_chunk;
  assign ecc_syndrome = decode_syndrome[event_chunk*VH_ECC_W+:VH_ECC_W];

endmodule
