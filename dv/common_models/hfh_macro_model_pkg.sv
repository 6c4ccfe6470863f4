// Instance counts of the macro models, read by testbenches to confirm a mapping.

package hfh_macro_model_pkg;

  int unsigned instances[string];

  function automatic void note_instance(string name);
    if (instances.exists(name)) begin
      instances[name] = instances[name] + 1;
    end else begin
      instances[name] = 1;
    end
  endfunction

  function automatic int unsigned instance_count(string name);
    return instances.exists(name) ? instances[name] : 0;
  endfunction

endpackage
