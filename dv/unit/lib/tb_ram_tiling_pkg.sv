// Shapes and macro counts of the RAM wrappers in the ASAP7 tiling build.
package tb_ram_tiling_pkg;

  string ram_shape[string];  // wrapper scope to port type and size
  string ram_macro[string];  // wrapper scope to macro name
  int ram_macros[string];  // wrapper scope to macro count

  // Returns the part of path ahead of the first occurrence of marker.
  function automatic string scope_before(string path, string marker);
    for (int i = 0; i + marker.len() <= path.len(); i++) begin
      if (path.substr(i, i + marker.len() - 1) == marker) begin
        return path.substr(0, i - 1);
      end
    end
    return path;
  endfunction

endpackage
