// Count of kept registers by role

package chw_tb_keep_count_pkg;
  int map_copies = 0;
  int map_loads = 0;
  int others = 0;
endpackage

module chw_tb_keep_count;
  // Find a name in the instance path
  function automatic bit path_has(input string path, input string name);
    for (int i = 0; i + name.len() <= path.len(); i++) begin
      if (path.substr(i, i + name.len() - 1) == name) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Count this instance by the role its path names
  initial begin
    string path;
    path = $sformatf("%m");
    if (path_has(path, "u_map_copy")) begin
      chw_tb_keep_count_pkg::map_copies++;
    end else if (path_has(path, "u_map_load")) begin
      chw_tb_keep_count_pkg::map_loads++;
    end else begin
      chw_tb_keep_count_pkg::others++;
    end
  end
endmodule

bind chw_keep_reg chw_tb_keep_count u_tb_keep_count ();
