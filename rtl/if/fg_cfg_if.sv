// Register configuration seen by the units.
interface fg_cfg_if
  import fg_pkg::*;
();
  dwell_cfg_t            next_set;  // set a dwell starting now captures
  dwell_cfg_t            active_set;  // set of the dwell last started
  logic [PROFILES-1:0]   next_profile_ok;  // profiles of next_set that pass the profile check
  logic                  apply;  // pulse from the dwell sequencer at each dwell start
  logic [SEQ_W-1:0]      start_seq;  // sequence number of the dwell starting now
  logic                  set_armed;  // a start now applies the pending set and claims coupling
  logic [31:0]           cycle;  // free-running clock count
  logic                  ring_enable;
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [4:0]            ring_log2_size;
  logic [SEQ_W-1:0]      ring_tail;
  logic [AXI_ADDR_W-1:0] dump_base;
  logic [31:0]           dump_stride;
  logic [AXI_ADDR_W-1:0] export_base;
  logic [31:0]           export_stride;

  modport csr(
    output next_set,
    output active_set,
    output next_profile_ok,
    input  apply,
    input  start_seq,
    output set_armed,
    output cycle,
    output ring_enable,
    output ring_base,
    output ring_log2_size,
    output ring_tail,
    output dump_base,
    output dump_stride,
    output export_base,
    output export_stride
  );

  modport unit(
    input  next_set,
    input  active_set,
    input  next_profile_ok,
    output apply,
    output start_seq,
    input  set_armed,
    input  cycle,
    input  ring_enable,
    input  ring_base,
    input  ring_log2_size,
    input  ring_tail,
    input  dump_base,
    input  dump_stride,
    input  export_base,
    input  export_stride
  );

  modport reader(
    input next_set,
    input active_set,
    input next_profile_ok,
    input apply,
    input start_seq,
    input set_armed,
    input cycle,
    input ring_enable,
    input ring_base,
    input ring_log2_size,
    input ring_tail,
    input dump_base,
    input dump_stride,
    input export_base,
    input export_stride
  );
endinterface
