# the HARQ back end behind a bank of base registers and a read mux, as the base reaches it in
# the look-aside top
SYNTH_ENDPOINTS_gdr_harq_axi_base_synth := 10

.PHONY: synth-unit-gdr_harq_axi_base_synth

synth-unit-gdr_harq_axi_base_synth:
	$(call SYNTH_RUN,gdr_harq_axi_base_synth,gdr_harq_axi_base_synth,)
