fbp_window_mgr_commit.sby