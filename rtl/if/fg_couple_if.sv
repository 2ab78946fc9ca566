// Coupling coefficient port from the register block.
interface fg_couple_if
  import fg_pkg::*;
();
  logic                      write;  // pulse, accepted write of the pending set
  logic [COUPLE_INDEX_W-1:0] write_index;  // N m + n
  logic                      write_imag;
  logic [COEF_W-1:0]         write_data;
  logic [2:0]                write_strb;  // byte lanes of [17:0]
  logic                      read;  // pulse, data COUPLE_READ_LATENCY clocks later
  logic [COUPLE_INDEX_W-1:0] read_index;
  logic                      read_imag;
  logic [COEF_W-1:0]         read_data;  // held until the next read
  logic                      loaded;  // pulse, the clock after a claimed set was loaded

  modport csr(
    output write,
    output write_index,
    output write_imag,
    output write_data,
    output write_strb,
    output read,
    output read_index,
    output read_imag,
    input  read_data,
    input  loaded
  );

  modport couple(
    input  write,
    input  write_index,
    input  write_imag,
    input  write_data,
    input  write_strb,
    input  read,
    input  read_index,
    input  read_imag,
    output read_data,
    output loaded
  );
endinterface
