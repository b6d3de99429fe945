// Top-level tests of the exchange, streams, interrupts and start.

task automatic run_scx_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
