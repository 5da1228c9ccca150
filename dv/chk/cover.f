dv/chk/lzf_job_cov.sv
dv/chk/lzf_dec_cov.sv
dv/chk/lzf_pwr_cov.sv
dv/chk/lzf_flip_cov.sv
dv/chk/lzf_pause_cov.sv
dv/chk/lzf_bank_cov.sv
dv/chk/lzf_park_cov.sv
dv/chk/lzf_cov_bind.sv
