// zonal egress program, mixed load, shared state and commit tests of the egress pass

task automatic egress_flow_test(input string name, output bit found);
  found = 0;
endtask
