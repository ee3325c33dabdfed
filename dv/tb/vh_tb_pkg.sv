// Testbench types, flit codecs and the environment classes
package vh_tb_pkg;

  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_func.vh"
  `include "vh_regmap.vh"

  typedef bit [VH_LINE_W-1:0] line_t;
  typedef bit [511:0] ldata_t;
  typedef bit [7:0] lpsn_t;
  typedef bit [63:0] lbe_t;
  typedef bit [VH_DAT_W-1:0] fbits_t;

  localparam longint FOREVER = 64'h7fff_ffff_ffff_ffff;

  // A failing test still leaves its coverage file
  import "DPI-C" function void vh_cov_write();

  // Inbound channels, TB to slice
  localparam int CH_REQ = 0;
  localparam int CH_SNP = 1;
  localparam int CH_RSP = 2;
  localparam int CH_DAT = 3;
  localparam int CH_P2P = 4;

  // Outbound channels, slice to TB
  localparam int OUT_SNP = 0;
  localparam int OUT_RSP = 1;
  localparam int OUT_DAT = 2;

  // Writeback kinds
  localparam int WB_DIRTY = 0;
  localparam int WB_CLEAN = 1;
  localparam int WB_EVICT = 2;

  typedef struct {
    bit [4:0] opc;
    bit [6:0] src;
    bit [6:0] tgt;
    bit [7:0] txnid;
    bit [1:0] qos;
    bit credited;
    bit [2:0] size;
    bit [47:0] addr;
  } req_t;

  typedef struct {
    bit [3:0] opc;
    bit [6:0] src;
    bit [6:0] tgt;
    bit [7:0] txnid;
    bit [8:0] htid;
    bit [2:0] resp;
    bit [1:0] err;
    bit fwd;
    bit dhome;
    bit pdirty;
    bit wbpend;
    bit [1:0] qos;
  } rsp_t;

  typedef struct {
    bit [3:0]  opc;
    bit [6:0]  src;
    bit [6:0]  tgt;
    bit [8:0]  htid;
    bit [41:0] line;
    bit [6:0]  fwd_node;
    bit [7:0]  fwd_txnid;
  } snp_t;

  typedef struct {
    bit [2:0] opc;
    bit [6:0] src;
    bit [6:0] tgt;
    bit [7:0] txnid;
    bit [8:0] htid;
    bit [2:0] resp;
    bit [1:0] err;
    bit inval;
    bit pdirty;
    bit beat;
    bit [31:0] be;
    bit [3:0] psn;
    bit [255:0] data;
  } dat_t;

  typedef struct {
    int ch;
    int src;
    int tgt;
    fbits_t bits;
    longint due;
  } flit_t;

  // Flit codecs
  function automatic bit [VH_REQ_W-1:0] req_pack(req_t r);
    bit [VH_REQ_W-1:0] f;
    f = '0;
    f[VH_REQ_OPC_LSB+:5] = r.opc;
    f[VH_REQ_SRC_LSB+:7] = r.src;
    f[VH_REQ_TGT_LSB+:7] = r.tgt;
    f[VH_REQ_TXN_LSB+:8] = r.txnid;
    f[VH_REQ_QOS_LSB+:2] = r.qos;
    f[VH_REQ_CRD_BIT] = r.credited;
    f[VH_REQ_SIZE_LSB+:3] = r.size;
    f[VH_REQ_ADDR_LSB+:48] = r.addr;
    return f;
  endfunction

  function automatic req_t req_unpack(bit [VH_REQ_W-1:0] f);
    req_t r;
    r.opc = f[VH_REQ_OPC_LSB+:5];
    r.src = f[VH_REQ_SRC_LSB+:7];
    r.tgt = f[VH_REQ_TGT_LSB+:7];
    r.txnid = f[VH_REQ_TXN_LSB+:8];
    r.qos = f[VH_REQ_QOS_LSB+:2];
    r.credited = f[VH_REQ_CRD_BIT];
    r.size = f[VH_REQ_SIZE_LSB+:3];
    r.addr = f[VH_REQ_ADDR_LSB+:48];
    return r;
  endfunction

  function automatic bit [VH_RSP_W-1:0] rsp_pack(rsp_t r);
    bit [VH_RSP_W-1:0] f;
    f = '0;
    f[VH_RSP_OPC_LSB+:4] = r.opc;
    f[VH_RSP_SRC_LSB+:7] = r.src;
    f[VH_RSP_TGT_LSB+:7] = r.tgt;
    f[VH_RSP_TXN_LSB+:8] = r.txnid;
    f[VH_RSP_HTID_LSB+:9] = r.htid;
    f[VH_RSP_RESP_LSB+:3] = r.resp;
    f[VH_RSP_ERR_LSB+:2] = r.err;
    f[VH_RSP_FWD_BIT] = r.fwd;
    f[VH_RSP_DHOME_BIT] = r.dhome;
    f[VH_RSP_PDIRTY_BIT] = r.pdirty;
    f[VH_RSP_WBPEND_BIT] = r.wbpend;
    f[VH_RSP_QOS_LSB+:2] = r.qos;
    return f;
  endfunction

  function automatic rsp_t rsp_unpack(bit [VH_RSP_W-1:0] f);
    rsp_t r;
    r.opc = f[VH_RSP_OPC_LSB+:4];
    r.src = f[VH_RSP_SRC_LSB+:7];
    r.tgt = f[VH_RSP_TGT_LSB+:7];
    r.txnid = f[VH_RSP_TXN_LSB+:8];
    r.htid = f[VH_RSP_HTID_LSB+:9];
    r.resp = f[VH_RSP_RESP_LSB+:3];
    r.err = f[VH_RSP_ERR_LSB+:2];
    r.fwd = f[VH_RSP_FWD_BIT];
    r.dhome = f[VH_RSP_DHOME_BIT];
    r.pdirty = f[VH_RSP_PDIRTY_BIT];
    r.wbpend = f[VH_RSP_WBPEND_BIT];
    r.qos = f[VH_RSP_QOS_LSB+:2];
    return r;
  endfunction

  function automatic snp_t snp_unpack(bit [VH_SNP_W-1:0] f);
    snp_t s;
    s.opc = f[VH_SNP_OPC_LSB+:4];
    s.src = f[VH_SNP_SRC_LSB+:7];
    s.tgt = f[VH_SNP_TGT_LSB+:7];
    s.htid = f[VH_SNP_HTID_LSB+:9];
    s.line = f[VH_SNP_LINE_LSB+:42];
    s.fwd_node = f[VH_SNP_FWDN_LSB+:7];
    s.fwd_txnid = f[VH_SNP_FWDT_LSB+:8];
    return s;
  endfunction

  function automatic bit [VH_SNP_W-1:0] snp_pack(snp_t s);
    bit [VH_SNP_W-1:0] f;
    f = '0;
    f[VH_SNP_OPC_LSB+:4] = s.opc;
    f[VH_SNP_SRC_LSB+:7] = s.src;
    f[VH_SNP_TGT_LSB+:7] = s.tgt;
    f[VH_SNP_HTID_LSB+:9] = s.htid;
    f[VH_SNP_LINE_LSB+:42] = s.line;
    f[VH_SNP_FWDN_LSB+:7] = s.fwd_node;
    f[VH_SNP_FWDT_LSB+:8] = s.fwd_txnid;
    return f;
  endfunction

  function automatic fbits_t dat_pack(dat_t d);
    fbits_t f;
    f = '0;
    f[VH_DAT_OPC_LSB+:3] = d.opc;
    f[VH_DAT_SRC_LSB+:7] = d.src;
    f[VH_DAT_TGT_LSB+:7] = d.tgt;
    f[VH_DAT_TXN_LSB+:8] = d.txnid;
    f[VH_DAT_HTID_LSB+:9] = d.htid;
    f[VH_DAT_RESP_LSB+:3] = d.resp;
    f[VH_DAT_ERR_LSB+:2] = d.err;
    f[VH_DAT_INVAL_BIT] = d.inval;
    f[VH_DAT_PDIRTY_BIT] = d.pdirty;
    f[VH_DAT_BEAT_BIT] = d.beat;
    f[VH_DAT_BE_LSB+:32] = d.be;
    f[VH_DAT_PSN_LSB+:4] = d.psn;
    f[VH_DAT_DATA_LSB+:256] = d.data;
    return f;
  endfunction

  function automatic dat_t dat_unpack(fbits_t f);
    dat_t d;
    d.opc = f[VH_DAT_OPC_LSB+:3];
    d.src = f[VH_DAT_SRC_LSB+:7];
    d.tgt = f[VH_DAT_TGT_LSB+:7];
    d.txnid = f[VH_DAT_TXN_LSB+:8];
    d.htid = f[VH_DAT_HTID_LSB+:9];
    d.resp = f[VH_DAT_RESP_LSB+:3];
    d.err = f[VH_DAT_ERR_LSB+:2];
    d.inval = f[VH_DAT_INVAL_BIT];
    d.pdirty = f[VH_DAT_PDIRTY_BIT];
    d.beat = f[VH_DAT_BEAT_BIT];
    d.be = f[VH_DAT_BE_LSB+:32];
    d.psn = f[VH_DAT_PSN_LSB+:4];
    d.data = f[VH_DAT_DATA_LSB+:256];
    return d;
  endfunction

  // Address helpers
  function automatic line_t line_of(bit [VH_SLA_W-1:0] sla, bit [4:0] slice);
    return vh_line_of_sla(sla, slice);
  endfunction

  function automatic bit [47:0] addr_of(line_t line);
    return {line, 6'b0};
  endfunction

  function automatic bit [VH_SLA_W-1:0] sla_of(line_t line);
    return line[VH_LINE_W-1:VH_SLA_LSB-VH_LINE_LSB];
  endfunction

  // Never-written memory holds a pattern built from the address
  function automatic ldata_t mem_pattern(line_t line);
    ldata_t d;
    for (int c = 0; c < 8; c++) d[c*64+:64] = {6'h2a, line, 13'h0, 3'(c)};
    return d;
  endfunction

  function automatic bit is_atomic(bit [4:0] opc);
    return opc >= VH_REQ_ATOM_ADD && opc <= VH_REQ_ATOM_UMAX;
  endfunction

  function automatic bit is_unique(bit [2:0] st);
    return st == VH_ST_UC || st == VH_ST_UD;
  endfunction

  function automatic bit is_dirty(bit [2:0] st);
    return st == VH_ST_UD || st == VH_ST_SD;
  endfunction

  function automatic string st_name(bit [2:0] st);
    case (st)
      VH_ST_I:  return "I";
      VH_ST_SC: return "SC";
      VH_ST_UC: return "UC";
      VH_ST_UD: return "UD";
      VH_ST_SD: return "SD";
      default:  return "??";
    endcase
  endfunction

  function automatic string opc_name(bit [4:0] opc);
    case (opc)
      VH_REQ_RD_SHARED: return "ReadShared";
      VH_REQ_RD_UNIQUE: return "ReadUnique";
      VH_REQ_UPGRADE: return "Upgrade";
      VH_REQ_WB_DIRTY: return "WriteBackDirty";
      VH_REQ_WB_CLEAN: return "WriteBackClean";
      VH_REQ_EVICT: return "Evict";
      VH_REQ_CLEAN_SHARED: return "CleanShared";
      VH_REQ_MAKE_INVALID: return "MakeInvalid";
      VH_REQ_RD_NOSNP: return "ReadNoSnp";
      VH_REQ_WR_NOSNP_FULL: return "WriteNoSnpFull";
      VH_REQ_WR_NOSNP_PTL: return "WriteNoSnpPtl";
      VH_REQ_EXCL_LOAD: return "ExclLoad";
      VH_REQ_EXCL_STORE: return "ExclStore";
      VH_REQ_PREFETCH: return "PrefetchRead";
      default: return is_atomic(opc) ? "Atomic" : "Unknown";
    endcase
  endfunction

  function automatic bit [63:0] get_bytes(ldata_t d, int off, int n);
    bit [63:0] v = '0;
    for (int i = 0; i < n; i++) v[i*8+:8] = d[(off+i)*8+:8];
    return v;
  endfunction

  // Atomic ALU on the target bytes, size 2 or 3
  function automatic bit [63:0] atomic_apply(bit [4:0] opc, bit [2:0] size, bit [63:0] old,
                                             bit [63:0] operand, bit [63:0] compare);
    bit [63:0] mask;
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] r;
    bit signed [63:0] sa;
    bit signed [63:0] sb;
    mask = (size == 3) ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff;
    a = old & mask;
    b = operand & mask;
    if (size == 3) begin
      sa = a;
      sb = b;
    end else begin
      sa = {{32{a[31]}}, a[31:0]};
      sb = {{32{b[31]}}, b[31:0]};
    end
    case (opc)
      VH_REQ_ATOM_ADD: r = a + b;
      VH_REQ_ATOM_SWAP: r = b;
      VH_REQ_ATOM_CAS: r = (a == (compare & mask)) ? b : a;
      VH_REQ_ATOM_SMIN: r = (sa < sb) ? a : b;
      VH_REQ_ATOM_SMAX: r = (sa > sb) ? a : b;
      VH_REQ_ATOM_UMIN: r = (a < b) ? a : b;
      VH_REQ_ATOM_UMAX: r = (a > b) ? a : b;
      default: r = a;
    endcase
    return r & mask;
  endfunction

  // Deterministic generator so that a seed fixes the whole run
  class vh_tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int range(int lo, int hi);
      bit [63:0] span;
      if (hi <= lo) return lo;
      span = 64'(hi - lo + 1);
      return lo + int'(next() % span);
    endfunction

    function bit chance(int pct);
      return range(0, 99) < pct;
    endfunction
  endclass

  typedef class vh_tb_env;

  `include "vh_tb_txn.svh"
  `include "vh_tb_arrays.svh"
  `include "vh_tb_mesh.svh"
  `include "vh_tb_mem.svh"
  `include "vh_tb_apb.svh"
  `include "vh_tb_check.svh"
  `include "vh_tb_node.svh"
  `include "vh_tb_traffic.svh"
  `include "vh_tb_env.svh"
  `include "vh_tb_tests.svh"

endpackage
