bind hfh_buf hfh_buf_check #(
    .CFG(CFG)
) u_buf_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cell_write_valid_i(cell_write_valid_i),
    .cell_write_cell_o (cell_write_cell_o),
    .cell_free_valid_i (cell_free_valid_i),
    .cell_free_i       (cell_free_i),
    .quota_valid_i     (quota_valid_i),
    .quota_i           (quota_i),
    .quota_grant_o     (quota_grant_o),
    .channel_cfg_i     (channel_cfg_i),
    .channel_cells_o   (channel_cells_o),
    .bank_free_count   (bank_free_count),
    .head_valid        (head_valid),
    .head_row          (head_row)
);
