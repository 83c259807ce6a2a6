// Checker binding for the weight bank

bind dln_wbank dln_wbank_chk #(
    .N_ELEM(N_ELEM),
    .N_USER(N_USER),
    .N_AUX (N_AUX)
) u_chk (
    .*,
    .commit_entries(u_commit.entry_q),
    .table_wr_addr (u_tables.wr_addr),
    .table_wr_mask (u_tables.wr_mask),
    .table_wr_data (u_tables.wr_data),
    .commit_alloc  (u_commit.entry_alloc),
    .commit_waiting(u_commit.commit_waiting)
);
