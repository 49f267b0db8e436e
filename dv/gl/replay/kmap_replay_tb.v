`timescale 1ns / 1ps

module kmap_replay_tb;

  localparam integer STAGES = 8;
  localparam real HALF = 5.208;
  localparam integer REPORT_LIMIT = 10;

  reg clk;
  reg [8191:0] recorded;
  reg [8*1024-1:0] record_path;
  reg [8*1024-1:0] window_path;
  reg [8*1024-1:0] vcd_path;
  integer record;
  integer window;
  integer code;
  integer cycle;
  integer first;
  integer last;
  integer checked;
  integer differ;
  integer unknown_before;
  integer unknown_window;
  integer held_skipped;
  integer reported;
  reg reset_seen;
  reg checking;
  reg dumping;
  reg ended;
  reg held_loaded;

  // Header registers without reset hold the random start value of the RTL
  // until the first header loads them, and a header only ever reloads them.
  // They are compared in every cycle from the first one in which their valid
  // is recorded high, and skipped before it.
  function held_output;
    input [8*64-1:0] name;
    begin
      held_output = 1'b0;
`ifdef REPLAY_HELD
      `define KMAP_HELD_BY(valid)
      `define KMAP_HELD(output) if (name == `"output`") held_output = 1'b1;
      `include `REPLAY_HELD
      `undef KMAP_HELD_BY
      `undef KMAP_HELD
`endif
    end
  endfunction

  function held_valid;
    input [8*64-1:0] name;
    begin
      held_valid = 1'b0;
`ifdef REPLAY_HELD
      `define KMAP_HELD_BY(valid) if (name == `"valid`") held_valid = 1'b1;
      `define KMAP_HELD(output)
      `include `REPLAY_HELD
      `undef KMAP_HELD_BY
      `undef KMAP_HELD
`endif
    end
  endfunction

  `define KMAP_IN(name, width) reg [(width)-1:0] name;
  `define KMAP_OUT(name, width) wire [(width)-1:0] name;
  `include `REPLAY_PORTS
  `undef KMAP_IN
  `undef KMAP_OUT

  `REPLAY_UNIT u_unit (
      `define KMAP_IN(name, width) .name(name),
      `define KMAP_OUT(name, width) .name(name),
      `include `REPLAY_PORTS
      `undef KMAP_IN
      `undef KMAP_OUT
      .clk(clk)
  );

  task fail;
    input [8*200-1:0] message;
    begin
      $display("replay: FAIL %0s", message);
      $finish;
    end
  endtask

  initial begin
    clk = 1'b0;
    cycle = 0;
    checked = 0;
    differ = 0;
    unknown_before = 0;
    unknown_window = 0;
    held_skipped = 0;
    reported = 0;
    held_loaded = 1'b0;
    reset_seen = 1'b0;
    checking = 1'b0;
    dumping = 1'b0;
    ended = 1'b0;

    if (!$value$plusargs("record=%s", record_path)) fail("no +record file");
    if (!$value$plusargs("window=%s", window_path)) fail("no +window file");
    if (!$value$plusargs("vcd=%s", vcd_path)) vcd_path = 0;
    record = $fopen(record_path, "r");
    if (record == 0) fail("cannot read the recording");
    window = $fopen(window_path, "r");
    if (window == 0) fail("cannot read the window");
    code = $fscanf(window, "%d %d", first, last);
    if (code != 2 || last <= first) fail("window file has no first and last cycle");
    $fclose(window);

    while (!ended) begin
      // inputs of the cycle, held from the falling edge
      `define KMAP_IN(name, width) \
      code = $fscanf(record, "%h", name); \
      if (code != 1) fail({"recording ends before the window does at ", `"name`"});
      `define KMAP_OUT(name, width)
      `include `REPLAY_PORTS
      `undef KMAP_IN
      `undef KMAP_OUT

      // compare from the first release of reset on
      if (rst_n !== 1'b1) reset_seen = 1'b1;
      else if (reset_seen) checking = 1'b1;

      if (cycle == first && vcd_path != 0) begin
        $dumpfile(vcd_path);
        $dumpvars(1, u_unit);
        dumping = 1'b1;
        $display("replay: activity from cycle %0d at %0t", cycle, $time);
      end

      #(HALF - 1.0);

      // outputs just ahead of the rising edge
      `define KMAP_IN(name, width)
      `define KMAP_OUT(name, width) \
      code = $fscanf(record, "%h", recorded); \
      if (code != 1) fail({"recording ends before the window does at ", `"name`"}); \
      if (checking && held_valid(`"name`") && recorded[0] === 1'b1) held_loaded = 1'b1; \
      if (checking && !held_loaded && held_output(`"name`")) held_skipped = held_skipped + 1; \
      else if (checking && name !== recorded[(width)-1:0]) begin \
        if ((^name) === 1'bx && cycle < first) unknown_before = unknown_before + 1; \
        else begin \
          if ((^name) === 1'bx) unknown_window = unknown_window + 1; \
          else differ = differ + 1; \
          if (reported < REPORT_LIMIT) \
            $display("replay: cycle %0d %0s is %h, recorded %h", cycle, `"name`", name, \
                     recorded[(width)-1:0]); \
          reported = reported + 1; \
        end \
      end
      `include `REPLAY_PORTS
      `undef KMAP_IN
      `undef KMAP_OUT
      if (checking) checked = checked + 1;

      #1.0 clk = 1'b1;
      #HALF clk = 1'b0;
      cycle = cycle + 1;
      if (cycle % 2000 == 0) $display("replay: cycle %0d", cycle);
      if (cycle == last) ended = 1'b1;
    end

    if (dumping) begin
      $dumpall;
      $dumpflush;
    end
    $display("replay: activity to cycle %0d at %0t", cycle, $time);
    $display(
        "replay: %0d cycles compared, %0d outputs differ, %0d unknown in the window, %0d unknown before it",
        checked, differ, unknown_window, unknown_before);
`ifdef REPLAY_HELD
    $display("replay: %0d header outputs skipped before their first header, first header %0s",
             held_skipped, held_loaded ? "reached the outputs" : "never reached the outputs");
    if (!held_loaded) differ = differ + 1;
`endif
    if (differ == 0 && unknown_window == 0 && checked > 0) $display("replay: PASS");
    else $display("replay: FAIL");
    $finish;
  end

endmodule
