POST_UNIT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
POST_ROOT := $(abspath $(POST_UNIT_DIR)/../../..)
BUILD ?= $(POST_ROOT)/build
POST_BUILD := $(abspath $(BUILD))/post

POST_RTL := \
	$(POST_ROOT)/rtl/cit_pkg.sv \
	$(POST_ROOT)/rtl/cit_fp_pkg.sv \
	$(POST_ROOT)/rtl/cit_tables_pkg.sv \
	$(POST_ROOT)/rtl/cit_fp32_mul.sv \
	$(POST_ROOT)/rtl/cit_fp32_add.sv \
	$(POST_ROOT)/rtl/cit_recip.sv \
	$(POST_ROOT)/rtl/cit_ram_1r1w.sv \
	$(POST_ROOT)/rtl/cit_pair_bank.sv \
	$(POST_ROOT)/rtl/cit_fifo.sv \
	$(POST_ROOT)/rtl/cit_post_walk.sv \
	$(POST_ROOT)/rtl/cit_post_recip.sv \
	$(POST_ROOT)/rtl/cit_post_out.sv \
	$(POST_ROOT)/rtl/cit_post_scale.sv \
	$(POST_ROOT)/rtl/cit_post_quant.sv \
	$(POST_ROOT)/rtl/cit_post.sv \
	$(POST_ROOT)/rtl/checkers/cit_hs_checker.sv \
	$(POST_ROOT)/rtl/checkers/cit_fifo_port_checker.sv \
	$(POST_ROOT)/rtl/checkers/cit_fifo_checker.sv \
	$(POST_ROOT)/rtl/checkers/cit_post_checker.sv \
	$(POST_ROOT)/dv/unit/post/post_tb_top.sv

POST_CPP := \
	$(POST_ROOT)/dv/unit/post/post_tb.cpp \
	$(POST_ROOT)/dv/model/cit_numerics.cpp

POST_SIM := $(POST_BUILD)/obj/Vpost_tb_top
POST_SIM_BF16 := $(POST_BUILD)/obj_bf16/Vpost_tb_top
POST_VERILATOR = verilator --cc --exe --build -j 2 --assert \
	  --x-assign unique --x-initial unique \
	  -CFLAGS -O2 -CFLAGS -I$(POST_ROOT)/dv/model -CFLAGS -std=c++17 -Wno-fatal \
	  --top-module post_tb_top

.PHONY: test-post
UNIT_TESTS += test-post

$(POST_SIM): $(POST_RTL) $(POST_CPP) $(POST_ROOT)/dv/model/cit_numerics.h
	mkdir -p $(POST_BUILD)
	$(POST_VERILATOR) -Mdir $(POST_BUILD)/obj $(POST_RTL) $(POST_CPP) > $(POST_BUILD)/build.log 2>&1 \
	  || (cat $(POST_BUILD)/build.log; exit 1)

# The build without INT8 output, whose bench sends BF16 blocks only
$(POST_SIM_BF16): $(POST_RTL) $(POST_CPP) $(POST_ROOT)/dv/model/cit_numerics.h
	mkdir -p $(POST_BUILD)
	$(POST_VERILATOR) -GHAS_INT8OUT=0 -CFLAGS -DPOST_HAS_INT8OUT=0 -Mdir $(POST_BUILD)/obj_bf16 \
	  $(POST_RTL) $(POST_CPP) > $(POST_BUILD)/build_bf16.log 2>&1 \
	  || (cat $(POST_BUILD)/build_bf16.log; exit 1)

test-post: $(POST_SIM) $(POST_SIM_BF16)
	$(POST_SIM) +verilator+rand+reset+2 +verilator+seed+7 | tee $(POST_BUILD)/test.log
	@grep -q '^PASS' $(POST_BUILD)/test.log
	$(POST_SIM_BF16) +verilator+rand+reset+2 +verilator+seed+8 | tee $(POST_BUILD)/test_bf16.log
	@grep -q '^PASS' $(POST_BUILD)/test_bf16.log
