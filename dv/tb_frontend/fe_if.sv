// fe_if: the signals of ib_frontend's ports, shared by the testbench classes.
// The testbench drives inputs one time unit after the rising edge and samples outputs three
// time units after it, once the combinational paths (queue bypass) have settled.
interface fe_if (
  input logic clk
);
  import ib_if_pkg::*;

  logic               rst_n;
  logic               fetch_enable;
  logic [31:0]        boot_addr;
  logic               fetch_user;
  // ITCM fetch port
  logic               itcm_req_valid;
  ib_fetch_req_t      itcm_req;
  logic               itcm_req_ready;
  logic               itcm_rsp_valid;
  ib_fetch_rsp_t      itcm_rsp;
  // I-cache fetch port
  logic               icache_req_valid;
  ib_ic_req_t         icache_req;
  logic               icache_req_ready;
  logic               icache_rsp_valid;
  ib_ic_rsp_t         icache_rsp;
  logic               icache_kill;
  // Decode
  logic [1:0]         fe_valid;
  ib_fe_instr_t [1:0] fe_instr;
  logic [1:0]         de_ready;
  // Redirect and training
  logic               redirect_valid;
  ib_redirect_t       redirect;
  logic               bp_update_valid;
  ib_bp_update_t      bp_update;
  // Testbench control of the occupancy assertion: set while the stream has no taken predictions
  logic               check_occupancy;
  // Coverage probe (driven from the frontend's internals): a refetch after a wrong length
  logic               cov_refetch;
endinterface
