// Top level with the clock, the slice, the reference monitor and the test program
module tb_top;
  import vh_tb_pkg::*;

  parameter int SET_W = 10;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  vh_tb_if tif (.clk(clk));

  vh_home #(
      .SET_W(SET_W)
  ) u_dut (
      .clk(clk),
      .rst_n(tif.rst_n),
      .strap_node_id(tif.strap_node_id),
      .strap_slice_idx(tif.strap_slice_idx),
      .req_in_valid(tif.req_in_valid),
      .req_in_flit(tif.req_in_flit),
      .snp_in_valid(tif.snp_in_valid),
      .snp_in_flit(tif.snp_in_flit),
      .rsp_in_valid(tif.rsp_in_valid),
      .rsp_in_flit(tif.rsp_in_flit),
      .dat_in_valid(tif.dat_in_valid),
      .dat_in_flit(tif.dat_in_flit),
      .snp_out_crd(tif.snp_out_crd),
      .rsp_out_crd(tif.rsp_out_crd),
      .dat_out_crd(tif.dat_out_crd),
      .axi_awready(tif.axi_awready),
      .axi_wready(tif.axi_wready),
      .axi_bid(tif.axi_bid),
      .axi_bresp(tif.axi_bresp),
      .axi_bvalid(tif.axi_bvalid),
      .axi_arready(tif.axi_arready),
      .axi_rid(tif.axi_rid),
      .axi_rdata(tif.axi_rdata),
      .axi_rresp(tif.axi_rresp),
      .axi_rlast(tif.axi_rlast),
      .axi_ruser(tif.axi_ruser),
      .axi_rvalid(tif.axi_rvalid),
      .apb_psel(tif.apb_psel),
      .apb_penable(tif.apb_penable),
      .apb_pwrite(tif.apb_pwrite),
      .apb_paddr(tif.apb_paddr),
      .apb_pwdata(tif.apb_pwdata),
      .apb_pstrb(tif.apb_pstrb),
      .apb_pprot(tif.apb_pprot),
      .req_in_crd(tif.req_in_crd),
      .snp_in_crd(tif.snp_in_crd),
      .rsp_in_crd(tif.rsp_in_crd),
      .dat_in_crd(tif.dat_in_crd),
      .snp_out_valid(tif.snp_out_valid),
      .snp_out_flit(tif.snp_out_flit),
      .rsp_out_valid(tif.rsp_out_valid),
      .rsp_out_flit(tif.rsp_out_flit),
      .dat_out_valid(tif.dat_out_valid),
      .dat_out_flit(tif.dat_out_flit),
      .axi_awid(tif.axi_awid),
      .axi_awaddr(tif.axi_awaddr),
      .axi_awlen(tif.axi_awlen),
      .axi_awsize(tif.axi_awsize),
      .axi_awburst(tif.axi_awburst),
      .axi_awvalid(tif.axi_awvalid),
      .axi_wdata(tif.axi_wdata),
      .axi_wstrb(tif.axi_wstrb),
      .axi_wlast(tif.axi_wlast),
      .axi_wuser(tif.axi_wuser),
      .axi_wvalid(tif.axi_wvalid),
      .axi_bready(tif.axi_bready),
      .axi_arid(tif.axi_arid),
      .axi_araddr(tif.axi_araddr),
      .axi_arlen(tif.axi_arlen),
      .axi_arsize(tif.axi_arsize),
      .axi_arburst(tif.axi_arburst),
      .axi_arvalid(tif.axi_arvalid),
      .axi_rready(tif.axi_rready),
      .apb_prdata(tif.apb_prdata),
      .apb_pready(tif.apb_pready),
      .apb_pslverr(tif.apb_pslverr),
      .irq(tif.irq)
  );

  // With +noref the monitor sees no clock edge, so it neither checks nor stops the run
  logic ref_on = 1'b1;
  logic ref_clk;
  assign ref_clk = clk & ref_on;
  initial ref_on = !$test$plusargs("noref");

  vh_ref_mon u_ref (
      .clk(ref_clk),
      .rst_n(tif.rst_n),
      .strap_node_id(tif.strap_node_id),
      .strap_slice_idx(tif.strap_slice_idx),
      .req_in_valid(tif.req_in_valid),
      .req_in_flit(tif.req_in_flit),
      .snp_in_valid(tif.snp_in_valid),
      .snp_in_flit(tif.snp_in_flit),
      .rsp_in_valid(tif.rsp_in_valid),
      .rsp_in_flit(tif.rsp_in_flit),
      .dat_in_valid(tif.dat_in_valid),
      .dat_in_flit(tif.dat_in_flit),
      .snp_out_crd(tif.snp_out_crd),
      .rsp_out_crd(tif.rsp_out_crd),
      .dat_out_crd(tif.dat_out_crd),
      .axi_awready(tif.axi_awready),
      .axi_wready(tif.axi_wready),
      .axi_bid(tif.axi_bid),
      .axi_bresp(tif.axi_bresp),
      .axi_bvalid(tif.axi_bvalid),
      .axi_arready(tif.axi_arready),
      .axi_rid(tif.axi_rid),
      .axi_rdata(tif.axi_rdata),
      .axi_rresp(tif.axi_rresp),
      .axi_rlast(tif.axi_rlast),
      .axi_ruser(tif.axi_ruser),
      .axi_rvalid(tif.axi_rvalid),
      .apb_psel(tif.apb_psel),
      .apb_penable(tif.apb_penable),
      .apb_pwrite(tif.apb_pwrite),
      .apb_paddr(tif.apb_paddr),
      .apb_pwdata(tif.apb_pwdata),
      .apb_pstrb(tif.apb_pstrb),
      .apb_pprot(tif.apb_pprot),
      .req_in_crd(tif.req_in_crd),
      .snp_in_crd(tif.snp_in_crd),
      .rsp_in_crd(tif.rsp_in_crd),
      .dat_in_crd(tif.dat_in_crd),
      .snp_out_valid(tif.snp_out_valid),
      .snp_out_flit(tif.snp_out_flit),
      .rsp_out_valid(tif.rsp_out_valid),
      .rsp_out_flit(tif.rsp_out_flit),
      .dat_out_valid(tif.dat_out_valid),
      .dat_out_flit(tif.dat_out_flit),
      .axi_awid(tif.axi_awid),
      .axi_awaddr(tif.axi_awaddr),
      .axi_awlen(tif.axi_awlen),
      .axi_awsize(tif.axi_awsize),
      .axi_awburst(tif.axi_awburst),
      .axi_awvalid(tif.axi_awvalid),
      .axi_wdata(tif.axi_wdata),
      .axi_wstrb(tif.axi_wstrb),
      .axi_wlast(tif.axi_wlast),
      .axi_wuser(tif.axi_wuser),
      .axi_wvalid(tif.axi_wvalid),
      .axi_bready(tif.axi_bready),
      .axi_arid(tif.axi_arid),
      .axi_araddr(tif.axi_araddr),
      .axi_arlen(tif.axi_arlen),
      .axi_arsize(tif.axi_arsize),
      .axi_arburst(tif.axi_arburst),
      .axi_arvalid(tif.axi_arvalid),
      .axi_rready(tif.axi_rready),
      .apb_prdata(tif.apb_prdata),
      .apb_pready(tif.apb_pready),
      .apb_pslverr(tif.apb_pslverr),
      .irq(tif.irq),
      .ref_errors(tif.ref_errors),
      .ref_checked(tif.ref_checked)
  );

  vh_cov_points u_cov (
      .clk(clk),
      .tif(tif)
  );

  // Every hierarchical path into the slice's arrays is here
  class vh_tb_backdoor_top extends vh_tb_backdoor;
    virtual function void ref_forget(line_t line);
      u_ref.forget_holders(line);
    endfunction

    virtual function void ref_uncontained(bit sure);
      u_ref.uncontained_found(sure);
    endfunction

    virtual function void ref_stray_axi(bit allow);
      u_ref.stray_axi = allow;
    endfunction

`ifdef VH_GATE
    // The gate-level netlist has no arrays to reach, so a test that needs them stops here
    virtual function int width(int ram);
      $fatal(1, "array backdoor used on the gate-level netlist");
      return 0;
    endfunction

    virtual function int depth(int ram);
      $fatal(1, "array backdoor used on the gate-level netlist");
      return 0;
    endfunction

    virtual function bd_word_t peek(int ram, int bank, int index);
      $fatal(1, "array backdoor used on the gate-level netlist");
      return '0;
    endfunction

    virtual function void poke(int ram, int bank, int index, bd_word_t w);
      $fatal(1, "array backdoor used on the gate-level netlist");
    endfunction
`else
    virtual function int width(int ram);
      case (ram)
        BD_BUF: return $bits(u_dut.u_dbuf.u_read.g_half[0].u_ram.mem[0]);
        BD_WQ: return $bits(u_dut.u_mem.u_wq.u_wd.u_data.mem[0]);
        BD_RRIP: return $bits(u_dut.u_llt.u_rrip.mem[0]);
        BD_PLRU: return $bits(u_dut.u_sf.u_plru.mem[0]);
        BD_LLT: return $bits(u_dut.u_llt.g_tag_bank[0].u_tag.mem[0]);
        BD_SF_TAG_A, BD_SF_TAG_B: return $bits(u_dut.u_sf.g_tag_bank[0].u_tag_a.mem[0]);
        BD_SF_STATE: return $bits(u_dut.u_sf.g_state_bank[0].u_state.mem[0]);
        default: return $bits(u_dut.u_lld.g_bank[0].u_ram.mem[0]);
      endcase
    endfunction

    virtual function int depth(int ram);
      case (ram)
        BD_BUF:  return $size(u_dut.u_dbuf.u_read.g_half[0].u_ram.mem);
        BD_WQ:   return $size(u_dut.u_mem.u_wq.u_wd.u_data.mem);
        BD_RRIP: return $size(u_dut.u_llt.u_rrip.mem);
        BD_PLRU: return $size(u_dut.u_sf.u_plru.mem);
        default: return $size(u_dut.u_llt.g_tag_bank[0].u_tag.mem);
      endcase
    endfunction

    virtual function bd_word_t peek(int ram, int bank, int index);
      bd_word_t w = '0;
      case (ram)
        BD_BUF:
        case (bank)
          0: w = bd_word_t'(u_dut.u_dbuf.u_read.g_half[0].u_ram.mem[index]);
          default: w = bd_word_t'(u_dut.u_dbuf.u_read.g_half[1].u_ram.mem[index]);
        endcase
        BD_WQ: w = bd_word_t'(u_dut.u_mem.u_wq.u_wd.u_data.mem[index]);
        BD_RRIP: w = bd_word_t'(u_dut.u_llt.u_rrip.mem[index]);
        BD_PLRU: w = bd_word_t'(u_dut.u_sf.u_plru.mem[index]);
        BD_LLT:
        case (bank)
          0: w = bd_word_t'(u_dut.u_llt.g_tag_bank[0].u_tag.mem[index]);
          default: w = bd_word_t'(u_dut.u_llt.g_tag_bank[1].u_tag.mem[index]);
        endcase
        BD_SF_TAG_A:
        case (bank)
          0: w = bd_word_t'(u_dut.u_sf.g_tag_bank[0].u_tag_a.mem[index]);
          default: w = bd_word_t'(u_dut.u_sf.g_tag_bank[1].u_tag_a.mem[index]);
        endcase
        BD_SF_TAG_B:
        case (bank)
          0: w = bd_word_t'(u_dut.u_sf.g_tag_bank[0].u_tag_b.mem[index]);
          default: w = bd_word_t'(u_dut.u_sf.g_tag_bank[1].u_tag_b.mem[index]);
        endcase
        BD_SF_STATE:
        case (bank)
          0: w = bd_word_t'(u_dut.u_sf.g_state_bank[0].u_state.mem[index]);
          1: w = bd_word_t'(u_dut.u_sf.g_state_bank[1].u_state.mem[index]);
          2: w = bd_word_t'(u_dut.u_sf.g_state_bank[2].u_state.mem[index]);
          default: w = bd_word_t'(u_dut.u_sf.g_state_bank[3].u_state.mem[index]);
        endcase
        default:
        case (bank)
          0: w = bd_word_t'(u_dut.u_lld.g_bank[0].u_ram.mem[index]);
          1: w = bd_word_t'(u_dut.u_lld.g_bank[1].u_ram.mem[index]);
          2: w = bd_word_t'(u_dut.u_lld.g_bank[2].u_ram.mem[index]);
          default: w = bd_word_t'(u_dut.u_lld.g_bank[3].u_ram.mem[index]);
        endcase
      endcase
      return w;
    endfunction

    virtual function void poke(int ram, int bank, int index, bd_word_t w);
      case (ram)
        BD_BUF:
        case (bank)
          0:
          u_dut.u_dbuf.u_read.g_half[0].u_ram.mem[index] =
              w[$bits(u_dut.u_dbuf.u_read.g_half[0].u_ram.mem[0])-1:0];
          default:
          u_dut.u_dbuf.u_read.g_half[1].u_ram.mem[index] =
              w[$bits(u_dut.u_dbuf.u_read.g_half[1].u_ram.mem[0])-1:0];
        endcase
        BD_WQ:
        u_dut.u_mem.u_wq.u_wd.u_data.mem[index] = w[$bits(u_dut.u_mem.u_wq.u_wd.u_data.mem[0])-1:0];
        BD_RRIP: u_dut.u_llt.u_rrip.mem[index] = w[$bits(u_dut.u_llt.u_rrip.mem[0])-1:0];
        BD_PLRU: u_dut.u_sf.u_plru.mem[index] = w[$bits(u_dut.u_sf.u_plru.mem[0])-1:0];
        BD_LLT:
        case (bank)
          0: u_dut.u_llt.g_tag_bank[0].u_tag.mem[index] = w[287:0];
          default: u_dut.u_llt.g_tag_bank[1].u_tag.mem[index] = w[287:0];
        endcase
        BD_SF_TAG_A:
        case (bank)
          0: u_dut.u_sf.g_tag_bank[0].u_tag_a.mem[index] = w;
          default: u_dut.u_sf.g_tag_bank[1].u_tag_a.mem[index] = w;
        endcase
        BD_SF_TAG_B:
        case (bank)
          0: u_dut.u_sf.g_tag_bank[0].u_tag_b.mem[index] = w;
          default: u_dut.u_sf.g_tag_bank[1].u_tag_b.mem[index] = w;
        endcase
        BD_SF_STATE:
        case (bank)
          0: u_dut.u_sf.g_state_bank[0].u_state.mem[index] = w;
          1: u_dut.u_sf.g_state_bank[1].u_state.mem[index] = w;
          2: u_dut.u_sf.g_state_bank[2].u_state.mem[index] = w;
          default: u_dut.u_sf.g_state_bank[3].u_state.mem[index] = w;
        endcase
        default:
        case (bank)
          0: u_dut.u_lld.g_bank[0].u_ram.mem[index] = w[291:0];
          1: u_dut.u_lld.g_bank[1].u_ram.mem[index] = w[291:0];
          2: u_dut.u_lld.g_bank[2].u_ram.mem[index] = w[291:0];
          default: u_dut.u_lld.g_bank[3].u_ram.mem[index] = w[291:0];
        endcase
      endcase
    endfunction
`endif
  endclass

  vh_tb_env env;
  vh_tb_tests tests;
  vh_tb_backdoor_top backdoor;

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("test=%s", name)) name = "rs_miss";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env = new(tif, 64'(seed), name);
    env.set_w = SET_W;
    backdoor = new();
    env.arrays.bd = backdoor;

    // Give the asynchronous reset a falling edge even when every flop starts random
    tif.rst_n = 1'b1;
    #1 tif.rst_n = 1'b0;
    tif.strap_node_id   = env.home_id;
    tif.strap_slice_idx = env.slice;
    env.mesh.drive_idle();
    env.mem.drive_idle();
    env.apb.drive(0, 0);
    tests = new(env);
    fork
      env.run();
    join_none
    tests.run(name);
  end
endmodule
