bind btn_csr_tb btn_cov_file u_cov_file ();
