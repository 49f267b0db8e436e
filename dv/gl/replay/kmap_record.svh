string path;
int file = 0;
bit started = 1'b0;

// the file opens at the first clock edge, so line n is the testbench's cycle n
always @(posedge clk) begin
  if (!started) begin
    started = 1'b1;
    if ($value$plusargs("record=%s", path)) begin
      file = $fopen({path, "/", unit_name(), ".hex"}, "w");
      if (file == 0) $error("cannot write %s/%s.hex", path, unit_name());
    end
  end

  // inputs, then outputs, as they stand before this edge
  if (file != 0) begin
    `define KMAP_IN(name, width) $fwrite(file, "%h ", name);
    `define KMAP_OUT(name, width)
    `include `KMAP_RECORD_PORTS
    `undef KMAP_IN
    `undef KMAP_OUT
    `define KMAP_IN(name, width)
    `define KMAP_OUT(name, width) $fwrite(file, "%h ", name);
    `include `KMAP_RECORD_PORTS
    `undef KMAP_IN
    `undef KMAP_OUT
    $fwrite(file, "\n");
  end
end

final if (file != 0) $fclose(file);
