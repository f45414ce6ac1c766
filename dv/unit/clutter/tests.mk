TESTS += clutter_small clutter_large

test-clutter_small:
	$(SIM) -f rtl/brk_small.f rtl/brk_clutter_checker.sv dv/unit/clutter/tb_clutter.sv --top tb_clutter --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_clutter)

test-clutter_large:
	$(SIM) -f rtl/brk_large.f rtl/brk_clutter_checker.sv dv/unit/clutter/tb_clutter.sv --top tb_clutter --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_clutter)

# The same tests with the RAM wrappers mapped to the macro models
TESTS += clutter_macros_small clutter_macros_large

test-clutter_macros_small:
	$(SIM) $(call SIM_DEFINE,BRK_MACROS) -f rtl/brk_small.f -f syn/models/macros.f rtl/brk_clutter_checker.sv dv/unit/clutter/tb_clutter.sv --top tb_clutter --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_clutter)

test-clutter_macros_large:
	$(SIM) $(call SIM_DEFINE,BRK_MACROS) -f rtl/brk_large.f -f syn/models/macros.f rtl/brk_clutter_checker.sv dv/unit/clutter/tb_clutter.sv --top tb_clutter --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_clutter)
