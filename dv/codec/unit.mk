# Codec unit tests and proofs.
TESTS += test-codec
FORMAL += formal-codec
LINT += lint-codec

CODEC_BUILD := $(BUILD)/codec
CODEC_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
	--x-assign unique --x-initial unique -O2 -j 0
CODEC_RTL := rtl/ldr_pkg.sv rtl/ldr_time_if.sv rtl/ldr_dec_if.sv rtl/ldr_res_if.sv -f rtl/ldr_codec.f
CODEC_SRCS := $(CODEC_RTL) rtl/chk/ldr_codec_chk.sv dv/codec/ldr_codec_tb.sv

.PHONY: lint-codec test-codec formal-codec
lint-codec:
	$(VLINT) --top-module ldr_codec_lint dv/codec/ldr_codec_lint.vlt $(CODEC_RTL) dv/codec/ldr_codec_lint.sv
	$(VLINT) --top-module ldr_codec_lint dv/codec/ldr_codec_lint.vlt $(CODEC_RTL) rtl/chk/ldr_codec_chk.sv dv/codec/ldr_codec_lint.sv
	$(SLANG) -q --top ldr_codec_lint $(CODEC_RTL) rtl/chk/ldr_codec_chk.sv dv/codec/ldr_codec_lint.sv

test-codec:
	@mkdir -p $(CODEC_BUILD)
	$(VERILATOR) $(CODEC_VFLAGS) --top-module ldr_codec_tb \
		--Mdir $(CODEC_BUILD)/obj -o ldr_codec_tb $(CODEC_SRCS) > $(CODEC_BUILD)/build.log 2>&1 \
		|| (tail -40 $(CODEC_BUILD)/build.log; exit 1)
	$(CODEC_BUILD)/obj/ldr_codec_tb +verilator+rand+reset+2 +verilator+seed+7 +cases=dv/tests/cases \
		| tee $(CODEC_BUILD)/test.log
	@grep -q '^PASS codec$$' $(CODEC_BUILD)/test.log

# PROOFS
CODEC_PROOFS := random erasure
formal-codec: $(addprefix formal-codec-,$(CODEC_PROOFS))
formal-codec-%:
	@mkdir -p $(CODEC_BUILD)
	timeout 600 $(SBY) -f -d $(CODEC_BUILD)/formal_$* dv/codec/ldr_codec.sby $*
	@grep -q '^PASS' $(CODEC_BUILD)/formal_$*/status
