// Speculative path tests, methods of toe_test

// Run the named test, found is clear when the name is not one of these
task automatic run_spec_test(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
