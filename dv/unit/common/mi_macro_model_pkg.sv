// =============================================================================
// mi_macro_model_pkg.sv : instance census of the macro models
// =============================================================================

package mi_macro_model_pkg;

  int instances[string];

  function automatic void register_instance(input string name);
    if (instances.exists(name)) begin
      instances[name]++;
    end else begin
      instances[name] = 1;
    end
  endfunction

  function automatic int instance_count(input string name);
    return instances.exists(name) ? instances[name] : 0;
  endfunction

endpackage
