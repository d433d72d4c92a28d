# adder tree unit testbench, included from the top Makefile

ADD_TREE_DIR := $(BUILD)/unit/add_tree

$(ADD_TREE_DIR)/obj/tb_add_tree: dv/unit/add_tree/tb_add_tree.sv rtl/eq/vn_add_tree.sv rtl/common/vn_csel_add.sv \
  rtl/common/vn_carry_save.sv rtl/common/vn_carry_save_chain.sv
	mkdir -p $(ADD_TREE_DIR)
	verilator --binary --timing --assert -Wno-fatal -j $(VL_JOBS) +incdir+rtl/include \
	  rtl/common/vn_carry_save.sv rtl/common/vn_carry_save_chain.sv rtl/common/vn_csel_add.sv rtl/eq/vn_add_tree.sv \
	  dv/unit/add_tree/tb_add_tree.sv \
	  --top-module tb_add_tree -Mdir $(ADD_TREE_DIR)/obj -o tb_add_tree > $(ADD_TREE_DIR)/build.log 2>&1 \
	  || (tail -30 $(ADD_TREE_DIR)/build.log; exit 1)

test-add-tree: $(ADD_TREE_DIR)/obj/tb_add_tree
	$(ADD_TREE_DIR)/obj/tb_add_tree +verilator+seed+$(SEED) > $(ADD_TREE_DIR)/run.log 2>&1 \
	  || (tail -20 $(ADD_TREE_DIR)/run.log; exit 1)
	grep '^add_tree' $(ADD_TREE_DIR)/run.log

.PHONY: test-add-tree
