// APB4 requester
class vh_tb_apb;
  vh_tb_env env;

  typedef struct {
    bit wr;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0] strb;
    int tag;
  } op_t;

  localparam int IDLE = 0;
  localparam int SETUP = 1;
  localparam int ACCESS = 2;
  localparam int DONE = 3;

  op_t q[$];
  op_t cur;
  int state;
  int next_tag;
  int done_tag;
  bit [31:0] last_rdata;
  bit last_err;

  // PPROT driven with every transfer, and the access cycles of the last transfer with PREADY low
  bit [2:0] prot;
  int last_waits;
  int waits;

  function new(vh_tb_env env);
    this.env = env;
    reset();
  endfunction

  function void reset();
    q.delete();
    state = IDLE;
    done_tag = next_tag - 1;
  endfunction

  function int push(bit wr, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb = 4'hf);
    op_t o;
    o.wr = wr;
    o.addr = addr;
    o.wdata = wdata;
    o.strb = wr ? strb : 4'h0;
    o.tag = next_tag++;
    q.push_back(o);
    return o.tag;
  endfunction

  function void drive(bit sel, bit en);
    env.vif.apb_psel = sel;
    env.vif.apb_penable = en;
    env.vif.apb_pwrite = sel ? cur.wr : 1'b0;
    env.vif.apb_paddr = sel ? cur.addr : '0;
    env.vif.apb_pwdata = sel ? cur.wdata : '0;
    env.vif.apb_pstrb = sel ? cur.strb : '0;
    env.vif.apb_pprot = sel ? prot : '0;
  endfunction

  function void act();
    if ((state == IDLE || state == DONE) && q.size() > 0) begin
      cur   = q.pop_front();
      state = SETUP;
      drive(1, 0);
    end else if (state == SETUP) begin
      state = ACCESS;
      waits = 0;
      drive(1, 1);
    end else if (state == ACCESS) begin
      drive(1, 1);
    end else begin
      state = IDLE;
      drive(0, 0);
    end
  endfunction

  function void observe();
    if (state == ACCESS && !env.vif.apb_pready) waits++;
    if (state == ACCESS && env.vif.apb_pready) begin
      last_rdata = env.vif.apb_prdata;
      last_err = env.vif.apb_pslverr;
      last_waits = waits;
      done_tag = cur.tag;
      state = DONE;
    end
  endfunction
endclass
