// Mesh scenarios: cost

  // Run a scenario of this group, if the name is one of them
  task automatic run_cost_scenario(string name, output bit found);
    found = 1'b0;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
