// =============================================================================
// mi_macro_model_pkg.sv : instance census of the macro models
// =============================================================================

package mi_macro_model_pkg;

  // A queue rather than an associative array, because Icarus compiles the
  // same models for the gate-level reset check and has no string keys
  string names[$];

  function automatic void register_instance(input string name);
    names.push_back(name);
  endfunction

  function automatic int instance_count(input string name);
    int count;
    count = 0;
    foreach (names[i]) begin
      if (names[i] == name) begin
        count++;
      end
    end
    return count;
  endfunction

  // Cycles in which a macro saw an unknown access enable, counted for the
  // gate-level reset check
  int unknown_enable_edges = 0;

  function automatic void check_enables(input logic [1:0] enables);
    if ($isunknown(enables)) begin
      unknown_enable_edges++;
    end
  endfunction

endpackage
