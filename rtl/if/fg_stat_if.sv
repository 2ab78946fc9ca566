// Status and events reported to the register block.
interface fg_stat_if
  import fg_pkg::*;
();
  // dwell sequencer
  logic                  dwell_active;
  logic                  late_event;  // one or more descriptors rejected this clock
  logic [4:0]            late_count;  // how many
  logic                  profile_event;  // a dwell was refused at start
  // front end
  logic                  rate_drop;
  // stages
  logic                  stage_a_busy;
  logic                  stage_b_busy;
  logic                  overrun_event;
  // record path
  logic                  commit;
  logic [31:0]           latency;  // clocks, last result
  logic                  latency_valid;
  logic [SEQ_W-1:0]      ring_head;
  logic [SEQ_W-1:0]      ring_issue;
  logic [SLOT_W:0]       slots_free;
  logic                  bus_error;
  logic [1:0]            bus_resp;
  logic [AXI_ADDR_W-1:0] bus_addr;
  logic [ID_W-1:0]       bus_id;
  logic                  export_skip;  // an export asked for is not written

  modport dwell(
    output dwell_active,
    output late_event,
    output late_count,
    output profile_event
  );

  modport ingest(
    output rate_drop
  );

  modport stage_a(
    output stage_a_busy
  );

  modport stage_b(
    output stage_b_busy
  );

  modport dma(
    output overrun_event,
    output commit,
    output latency,
    output latency_valid,
    output ring_head,
    output ring_issue,
    output slots_free,
    output bus_error,
    output bus_resp,
    output bus_addr,
    output bus_id,
    output export_skip
  );

  modport csr(
    input dwell_active,
    input late_event,
    input late_count,
    input profile_event,
    input rate_drop,
    input stage_a_busy,
    input stage_b_busy,
    input overrun_event,
    input commit,
    input latency,
    input latency_valid,
    input ring_head,
    input ring_issue,
    input slots_free,
    input bus_error,
    input bus_resp,
    input bus_addr,
    input bus_id,
    input export_skip
  );
endinterface
