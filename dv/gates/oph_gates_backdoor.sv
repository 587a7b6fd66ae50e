// Netlist backdoor stub

module oph_gates_backdoor;

  // Stop the run on any backdoor access
  // The netlist is flat, so the model RAMs of the RTL have no instance to reach.
  task automatic backdoor_flip(input int address, input int bit_index);
    $fatal(1, "gates: backdoor_flip(%0d, %0d) at %m, which the netlist cannot serve", address,
           bit_index);
  endtask

  function automatic logic [63:0] backdoor_read(input int address);
    $fatal(1, "gates: backdoor_read(%0d) at %m, which the netlist cannot serve", address);
    return 'x;
  endfunction

endmodule
