bind btn_stat_tb btn_cov_file u_cov_file ();
