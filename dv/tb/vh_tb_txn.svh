// Requester-side transaction record
class vh_tb_txn;
  int node;
  bit [4:0] opc;
  line_t line;
  bit [47:0] addr;
  bit [2:0] size;
  bit [7:0] txnid;
  bit [1:0] qos;
  bit credited;

  // Completion fields
  bit [8:0] htid;
  ldata_t data;
  lpsn_t psn;
  bit [1:0] beats;
  bit [2:0] resp;
  bit [1:0] err;
  int data_src;
  bit got_comp;
  bit got_dbid;

  // Write side
  ldata_t wdata;
  lbe_t wbe;
  lpsn_t wpsn;
  bit [63:0] operand;
  bit [63:0] compare;

  // Bookkeeping
  longint t_issue;
  longint t_send;
  longint t_wire;
  longint t_accept;
  longint t_first_data;
  longint t_done;
  bit done;
  bit declined;
  int retries;
  bit wait_grant;
  bit expect_err;
  bit write_after;
  bit home_write;
  bit readback;
  ldata_t expect_data;
  lpsn_t expect_psn;

  // Misbehavior and error expectations
  bit no_data;
  bit no_ack;
  bit dup_ack;
  bit extra_beat;
  bit expect_poison;
  // Either the data or the zeros of a tracker timeout, when the test sweeps across it
  bit timeout_ok;
  bit allow_ud;

  function new(int node, bit [4:0] opc, bit [47:0] addr, bit [2:0] size);
    this.node = node;
    this.opc = opc;
    this.addr = addr;
    this.line = addr[47:6];
    this.size = size;
    this.data_src = -1;
    this.t_wire = -1;
  endfunction

  function string describe();
    return $sformatf("node %0d %s line %h txnid %0d", node, opc_name(opc), line, txnid);
  endfunction
endclass

// Line held in a private cache
class vh_tb_cline;
  bit [2:0] st;
  ldata_t data;
  lpsn_t psn;
endclass

// Writeback buffer entry; the line stays here until its data or Comp has gone
class vh_tb_wb;
  int kind;
  bit [2:0] st;
  ldata_t data;
  lpsn_t psn;
  bit has_data;
  bit inval;
  vh_tb_txn txn;
endclass

class vh_tb_txn_q;
  vh_tb_txn q[$];
endclass

class vh_tb_flit_q;
  flit_t q[$];
endclass
