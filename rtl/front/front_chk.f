rtl/front/bza_front_chk.sv
rtl/front/bza_job_table_chk.sv
