string path;
string file_name;
string first_line;
int file = 0;
int edges = 0;
bit recording = 1'b0;

// Line n of the file is the testbench's cycle n. The file opens at the second
// edge and the first line waits for it, because a stage takes its file name
// from stg_id, which the hierarchical build has not driven yet at the first
// edge.
always @(posedge clk) begin
  string line;

  if (edges == 0) recording = $value$plusargs("record=%s", path);

  // inputs, then outputs, as they stand before this edge
  if (recording) begin
    line = "";
    `define KMAP_IN(name, width) line = {line, $sformatf("%h ", name)};
    `define KMAP_OUT(name, width)
    `include `KMAP_RECORD_PORTS
    `undef KMAP_IN
    `undef KMAP_OUT
    `define KMAP_IN(name, width)
    `define KMAP_OUT(name, width) line = {line, $sformatf("%h ", name)};
    `include `KMAP_RECORD_PORTS
    `undef KMAP_IN
    `undef KMAP_OUT

    if (edges == 0) begin
      first_line = line;
    end else if (edges == 1) begin
      file_name = unit_name();
      file = $fopen({path, "/", file_name, ".hex"}, "w");
      if (file == 0) $error("cannot write %s/%s.hex", path, file_name);
      else $fwrite(file, "%s\n%s\n", first_line, line);
    end else if (file != 0) begin
      if (unit_name() != file_name) $error("%s.hex is also written by %s", file_name, unit_name());
      $fwrite(file, "%s\n", line);
    end
  end

  if (edges < 2) edges++;
end

final if (file != 0) $fclose(file);
