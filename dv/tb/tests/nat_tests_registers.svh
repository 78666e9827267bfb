// Tests of the registers area, included in nat_tb

task automatic run_register_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

// Cycle budget of a test in this file, 0 for the default
function automatic longint unsigned register_budget(string name);
  case (name)
    default: return 0;
  endcase
endfunction
