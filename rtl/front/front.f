rtl/front/bza_front_pkg.sv
rtl/front/bza_regs.sv
rtl/front/bza_stats.sv
rtl/front/bza_desc_fetch.sv
rtl/front/bza_job_table.sv
rtl/front/bza_cpl_writer.sv
rtl/front/bza_irq.sv
rtl/front/bza_front.sv
