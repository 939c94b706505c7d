CLU_SPLIT_SOURCES := -Irtl -f rtl/common/abd_common.f -f rtl/clu/abd_clu.f dv/unit/clu_split/tb_clu_split.sv
CLU_SPLIT_CELLS := $(BUILD)/clu_split/cells-$(SEED)

TESTS += test-clu-split

$(CLU_SPLIT_CELLS)/cells.txt: dv/unit/clu_split/split_vectors.py dv/model/abd_model/split.py
	@mkdir -p $(CLU_SPLIT_CELLS)
	@$(PYTHON) dv/unit/clu_split/split_vectors.py --out $(CLU_SPLIT_CELLS) --seed $(SEED)

test-clu-split: $(CLU_SPLIT_CELLS)/cells.txt
	$(call verilator_build,clu_split,tb_clu_split,$(CLU_SPLIT_SOURCES))
	$(call sim_run,clu_split,tb_clu_split,+folder=$(CLU_SPLIT_CELLS))
	@grep -E "^WORST SPLIT MARGIN|cells checked" $(BUILD)/clu_split/run.log
	$(call test_pass)
