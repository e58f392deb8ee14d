// Register of the macro model instances, read by testbenches to count placed macros.
package atr_macro_census_pkg;

  string instances[$];

  function automatic void enrol(string path);
    instances.push_back(path);
  endfunction

  function automatic int unsigned count_under(string prefix);
    int unsigned count = 0;
    foreach (instances[index]) begin
      if (instances[index].len() > prefix.len() && instances[index].substr(
              0, prefix.len() - 1
          ) == prefix) begin
        count++;
      end
    end
    return count;
  endfunction

endpackage
