VERILATOR ?= verilator
JOB_PARSER_BUILD ?= build/unit/job_parser
JOB_PARSER_OPT ?= -O2
JOB_PARSER_RTL := rtl/gdr_pkg.sv rtl/gdr_bg_pkg.sv rtl/gdr_job_parser_front.sv rtl/gdr_job_parser_back.sv \
  rtl/gdr_job_parser.sv
JOB_PARSER_TB := dv/unit/job_parser/tb.cpp
JOB_PARSER_VLT := dv/unit/job_parser/waivers.vlt
JOB_PARSER_MODEL := $(addprefix dv/model/,gdr_segment.cpp gdr_basegraph.cpp gdr_ratematch.cpp gdr_crc.cpp gdr_ldpc.cpp)

# builds as LANES_INLINE
JOB_PARSER_BUILDS := 384_0 96_1
JOB_PARSER_BINS := $(foreach b,$(JOB_PARSER_BUILDS),$(JOB_PARSER_BUILD)/$(b)/Vgdr_job_parser)

UNIT_TESTS += unit-job_parser

.PHONY: unit-job_parser
unit-job_parser: $(JOB_PARSER_BINS)
	@for bin in $(JOB_PARSER_BINS); do $$bin +verilator+rand+reset+2 || exit 1; done

$(JOB_PARSER_BUILD)/%/Vgdr_job_parser: $(JOB_PARSER_RTL) $(JOB_PARSER_TB) $(JOB_PARSER_VLT) $(JOB_PARSER_MODEL) rtl/gdr_assert.svh
	@mkdir -p $(@D)
	$(eval parser_params := $(subst _, ,$*))
	$(VERILATOR) --cc --exe --build -j 4 -Wall --assert --x-assign unique --x-initial unique \
	  -Irtl --top-module gdr_job_parser \
	  -GLANES=$(word 1,$(parser_params)) -GINLINE=$(word 2,$(parser_params)) \
	  -CFLAGS "$(JOB_PARSER_OPT) -std=c++17 -I$(abspath dv/model) -DTB_LANES=$(word 1,$(parser_params)) -DTB_INLINE=$(word 2,$(parser_params))" \
	  --Mdir $(@D) -o Vgdr_job_parser \
	  $(JOB_PARSER_VLT) $(JOB_PARSER_RTL) $(abspath $(JOB_PARSER_TB)) $(abspath $(JOB_PARSER_MODEL))
