// One mode per tile checkers bound into the top level

bind chw_top chw_fv_modes_path #(
    .N     (N),
    .UPSETS(1'b1)
) u_fv_modes (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_disturbed(chw_tb_pe_pkg::req_done || (chw_tb_keep_pkg::flips_done != 0) ||
                 chw_tb_stuck_pkg::disturbing),
    .i_st_active(st_active),
    .i_check_dw (check_dw)
);
