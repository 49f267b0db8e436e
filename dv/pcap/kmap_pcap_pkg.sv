package kmap_pcap_pkg;

  localparam int KP_MAX_FRAME = 2048;

  import "DPI-C" function int kp_open_read(input string path);
  import "DPI-C" function int kp_read(
    input int h,
    output byte unsigned frame[KP_MAX_FRAME],
    input int max,
    output int len,
    output longint ts_ns
  );
  import "DPI-C" function int kp_open_write(input string path);
  import "DPI-C" function void kp_write(
    input int h,
    input byte unsigned frame[KP_MAX_FRAME],
    input int len,
    input longint ts_ns
  );
  import "DPI-C" function int kp_side_open(input string path);
  import "DPI-C" function int kp_side_read(
    input int h,
    output longint v0,
    output longint v1,
    output longint v2,
    output longint v3
  );
  import "DPI-C" function void kp_close(input int h);

endpackage
