VERILATOR ?= verilator
LLR_POOL_BUILD ?= build/unit/llr_pool
LLR_POOL_OPT ?= -O2
LLR_POOL_SEED ?= 1
LLR_POOL_RTL := rtl/gdr_pkg.sv rtl/gdr_pool_pkg.sv rtl/gdr_fifo.sv rtl/gdr_ram_1r1w.sv rtl/gdr_pool_alloc.sv \
  rtl/gdr_pool_pack.sv rtl/gdr_pool_release.sv rtl/gdr_pool_share.sv rtl/gdr_pool_store.sv rtl/gdr_llr_pool.sv \
  rtl/gdr_stream_ingress.sv dv/unit/llr_pool/gdr_pool_tb.sv
LLR_POOL_TB := dv/unit/llr_pool/tb.cpp
LLR_POOL_VLT := dv/unit/llr_pool/waivers.vlt

# one build per variant: in (inline, with the stream ingress) and la (look-aside)
LLR_POOL_BINS := $(LLR_POOL_BUILD)/in/Vgdr_pool_tb $(LLR_POOL_BUILD)/la/Vgdr_pool_tb
UNIT_SHARED_BINS += $(LLR_POOL_BINS)

# corner cases that run on their own, each in the build it needs
LLR_POOL_CASES_IN := unit-llr_pool-release_reuse unit-llr_pool-release_pending unit-llr_pool-release_pending_new \
  unit-llr_pool-release_after_read unit-llr_pool-release_read_end
LLR_POOL_CASES_LA := unit-llr_pool-zombie_single unit-llr_pool-fetch_with_beat unit-llr_pool-release_after_beat \
  unit-llr_pool-release_after_last

UNIT_TESTS += unit-llr_pool $(LLR_POOL_CASES_IN) $(LLR_POOL_CASES_LA)

.PHONY: unit-llr_pool $(LLR_POOL_CASES_IN) $(LLR_POOL_CASES_LA)
unit-llr_pool: $(LLR_POOL_BINS)
	@for bin in $(LLR_POOL_BINS); do $$bin +verilator+rand+reset+2 +seed=$(LLR_POOL_SEED) || exit 1; done

$(LLR_POOL_CASES_IN): unit-llr_pool-%: $(LLR_POOL_BUILD)/in/Vgdr_pool_tb
	@$< +verilator+rand+reset+2 +seed=$(LLR_POOL_SEED) +case=$*

$(LLR_POOL_CASES_LA): unit-llr_pool-%: $(LLR_POOL_BUILD)/la/Vgdr_pool_tb
	@$< +verilator+rand+reset+2 +seed=$(LLR_POOL_SEED) +case=$*

$(LLR_POOL_BUILD)/%/Vgdr_pool_tb: $(LLR_POOL_RTL) $(LLR_POOL_TB) $(LLR_POOL_VLT) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 -Wall --assert --x-assign unique --x-initial unique -Irtl \
	  --top-module gdr_pool_tb -GINLINE=$(if $(filter in,$*),1,0) \
	  -CFLAGS "$(LLR_POOL_OPT) -DTB_INLINE=$(if $(filter in,$*),1,0)" \
	  --Mdir $(@D) -o Vgdr_pool_tb \
	  $(LLR_POOL_VLT) $(LLR_POOL_RTL) $(abspath $(LLR_POOL_TB))
