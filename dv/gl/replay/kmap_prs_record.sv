`define KMAP_RECORD_PORTS "kmap_prs_ports.vh"

module kmap_prs_record (
    `define KMAP_IN(name, width) name,
    `define KMAP_OUT(name, width) name,
    `include `KMAP_RECORD_PORTS
    `undef KMAP_IN
    `undef KMAP_OUT
    clk
);
  input logic clk;
  `define KMAP_IN(name, width) input logic [(width)-1:0] name;
  `define KMAP_OUT(name, width) input logic [(width)-1:0] name;
  `include `KMAP_RECORD_PORTS
  `undef KMAP_IN
  `undef KMAP_OUT

  function automatic string unit_name();
    return "kmap_prs";
  endfunction

  `include "kmap_record.svh"
endmodule

`undef KMAP_RECORD_PORTS
