rtl/checkers/cit_cmd_checker.sv
rtl/checkers/cit_dma_checker.sv
rtl/checkers/cit_dma_rd_checker.sv
rtl/checkers/cit_dma_wr_checker.sv
rtl/checkers/cit_fifo_port_checker.sv
rtl/checkers/cit_fifo_checker.sv
rtl/checkers/cit_fifo_ram_checker.sv
rtl/checkers/cit_fmcu_checker.sv
rtl/checkers/cit_gbuf_checker.sv
rtl/checkers/cit_hs_checker.sv
rtl/checkers/cit_kvq_checker.sv
rtl/checkers/cit_kvq_land_checker.sv
rtl/checkers/cit_kvq_match_checker.sv
rtl/checkers/cit_kvq_rotate_checker.sv
rtl/checkers/cit_post_checker.sv
rtl/checkers/cit_pquant_checker.sv
rtl/checkers/cit_rfu_checker.sv
rtl/checkers/cit_sas_checker.sv
rtl/checkers/cit_stmu_checker.sv
rtl/checkers/cit_sas_order_checker.sv
rtl/checkers/cit_drain_checker.sv
