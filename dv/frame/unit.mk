# Frame clock: four-channel testbench and skew proof.
FRAME_DIR := $(BUILD)/frame
FRAME_RTL := rtl/ldr_pkg.sv rtl/ldr_time_if.sv rtl/ldr_cfg_if.sv rtl/ldr_marker_if.sv \
             -f rtl/ldr_frame.f rtl/chk/ldr_frame_chk.sv
FRAME_TBFLAGS := --binary --timing --assert --timescale 1ns/1fs -Wall -Wno-fatal \
                 -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL --x-assign unique --x-initial unique \
                 -O2 -j $(VJOBS) $(VCOV)
FRAME_RUN := +verilator+rand+reset+2

# scenario:seed pairs run at 512 cycles a frame, then the 4,096-cycle runs
FRAME_CASES_512 := clean:1 clean:2 clean:3 clean:4 silent:5 silent:6 twofaced:7 twofaced:8 \
                   spread:9 circle:10 skewed:11 latejoin:12 latejoin_twofaced:13
FRAME_CASES_4096 := circle:21 twofaced:22
# Start cases at 512 cycles a frame, scenario:band:seed:edges with rounded or exact link model
# edges. These are the worst seeds of frame-start-sweep and the runs that missed 8 frames
# before the settled-round streak.
FRAME_START_CASES := latejoin_twofaced:wide:413:exact latejoin_twofaced:narrow:410:exact \
                     twofaced:wide:13:exact twofaced:wide:179:exact twofaced:narrow:129:rounded \
                     silent:wide:31:rounded twofaced:wide:381:rounded
# Known failures of the start, scenario:band:seed with exact link model edges, found by
# frame-start-sweep. An even seed takes one of the 16 rate sign combinations, as in the sweep.
# Such a run prints KNOWN FAIL when the start time is its only failure, and a listed case that
# passes fails the target.
FRAME_START_KNOWN := twofaced:wide:420 twofaced:wide:1636 twofaced:narrow:1636 twofaced:wide:1882 \
                     twofaced:narrow:1882
FRAME_REC_CASES := record_hold record_markers record_expire coarse_jump lonely
# scenario:band:low:high link phases of the 4,096-cycle runs at every rate sign combination.
# LINK_COMP takes the half-cycle step at or below each delay, except in the narrow silent runs,
# which keep it at reset to cover any phase.
FRAME_PHASE_CASES := sweep_silent:narrow:0:0.95 sweep_silent:narrow:0.95:0 \
                     sweep_silent:narrow:0.45:0.95 sweep_silent:wide:0:0.95 \
                     sweep_silent:wide:0.95:0 sweep_silent:wide:0.45:0.95 \
                     sweep_twofaced:narrow:0:0.09 sweep_twofaced:narrow:0.09:0 \
                     sweep_twofaced:wide:0:0.09 sweep_twofaced:wide:0.09:0

# Spread bound of each dead band and the largest link phase past LINK_COMP of the narrow band's
# 3-cycle set with a two-faced channel, as the specification gives them. The wide band has no
# 3-cycle set (-1). With one lost fault-free marker in every gap of frames the bounds are one
# cycle more.
FRAME_BOUND_WIDE := 4
FRAME_PHASE3_WIDE := -1
FRAME_BOUND_NARROW := 3
FRAME_PHASE3_NARROW := 0.09375
FRAME_LOST_BOUND_WIDE := 5
FRAME_LOST_GAP_WIDE := 9
FRAME_LOST_BOUND_NARROW := 4
FRAME_LOST_GAP_NARROW := 65
FRAME_BAND_wide := +narrow=0 +bound=$(FRAME_BOUND_WIDE) +phase3=$(FRAME_PHASE3_WIDE)
FRAME_BAND_narrow := +narrow=1 +bound=$(FRAME_BOUND_NARROW) +phase3=$(FRAME_PHASE3_NARROW)
FRAME_LOST_wide := +narrow=0 +bound=$(FRAME_LOST_BOUND_WIDE) +phase3=$(FRAME_PHASE3_WIDE) \
                   +drop=$(FRAME_LOST_GAP_WIDE) +frames=48
FRAME_LOST_narrow := +narrow=1 +bound=$(FRAME_LOST_BOUND_NARROW) +phase3=$(FRAME_PHASE3_NARROW) \
                     +drop=$(FRAME_LOST_GAP_NARROW) +frames=144
FRAME_SH_BANDS := band_narrow="$(FRAME_BAND_narrow)"; band_wide="$(FRAME_BAND_wide)"; \
                  lost_narrow="$(FRAME_LOST_narrow)"; lost_wide="$(FRAME_LOST_wide)";

# Overtaking attack, frame:kind:band:low:high link phases. fixed runs 48 frames at each rate sign
# combination of the fault-free channels (the faulty channel's oscillator does not enter its
# marker times), drop does the same and loses one fault-free marker in every gap of the band's
# lost-marker assumption (48 frames wide, 144 narrow), and steer lets the attack steer the
# oscillators within ±100 ppm for 64 frames on two seeds.
FRAME_OVERTAKE_CASES := 4096:fixed:wide:0:0 4096:fixed:wide:0.45:0.45 4096:fixed:wide:0.49:0.49 \
                        4096:fixed:wide:0.95:0.95 4096:fixed:wide:0:0.95 4096:fixed:wide:0.95:0 \
                        4096:steer:wide:0:0 4096:steer:wide:0.09:0.09 4096:steer:wide:0.45:0.45 \
                        4096:steer:wide:0.49:0.49 4096:drop:wide:0:0 4096:drop:wide:0.49:0.49 \
                        4096:fixed:narrow:0:0 4096:steer:narrow:0:0 4096:steer:narrow:0.09:0.09 \
                        4096:drop:narrow:0:0 512:steer:wide:0.49:0.49 512:fixed:wide:0.95:0.95
# Cases with a run above its limit on the current locked rule. Such a run prints KNOWN FAIL when
# its spread is the only failure, and a listed case whose runs all pass fails the target.
FRAME_OVERTAKE_KNOWN :=

.PHONY: test-frame formal-frame lint-frame
TESTS += test-frame
FORMAL += formal-frame
LINT += lint-frame

FRAME_LINT := rtl/ldr_pkg.sv rtl/ldr_cfg_if.sv rtl/ldr_marker_if.sv rtl/ldr_time_if.sv \
              -f rtl/ldr_frame.f rtl/chk/ldr_frame_chk.sv dv/frame/ldr_frame_lint.sv

lint-frame:
	$(VLINT) --top-module ldr_frame_lint $(FRAME_LINT)
	$(VLINT) --top-module ldr_frame_lint -GFrameCycles=512 $(FRAME_LINT)
	$(SLANG) -q --top ldr_frame_lint $(FRAME_LINT)

# The skew proof steps all three fault-free clocks one frame at a time, with a phase for each
# link direction, in each band. The locked proofs check the frame clock RTL cycle by cycle
# against its reference, by 8-step induction. narrow_twofaced_limit must find its
# counterexample, the narrow band losing the wide band's bound at phases near half a cycle.
FRAME_SKEW_TASKS := wide_silent wide_twofaced wide_lost wide_lost_step narrow_silent \
                    narrow_twofaced narrow_lost narrow_lost_step narrow_twofaced_limit \
                    wide_silent512 wide_twofaced512 narrow_silent512 narrow_twofaced512 \
                    slack_symmetry

formal-frame:
	@mkdir -p $(FRAME_DIR)
	@set -e; for t in $(FRAME_SKEW_TASKS); do \
	  start=$$(date +%s); \
	  $(SBY) -f -d $(FRAME_DIR)/skew_$$t dv/frame/ldr_frame_skew.sby $$t; \
	  echo "skew_$$t: $$(( $$(date +%s) - start )) s"; done
	$(SBY) -f -d $(FRAME_DIR)/locked512 dv/frame/ldr_frame_rtl.sby locked512
	$(SBY) -f -d $(FRAME_DIR)/locked4096 dv/frame/ldr_frame_rtl.sby locked4096

# The link's marker delivery, one link looped back through a PHY delay line in one clock
# domain, at 16 cycles a frame and a 2-cycle PHY. BMC to depth 24, which covers the first
# markers after the receiver aligns. Each further step doubles the run time.
FORMAL += formal-link-marker
.PHONY: formal-link-marker
formal-link-marker:
	@mkdir -p $(FRAME_DIR)
	$(SBY) -f -d $(FRAME_DIR)/link_marker_reach dv/link/formal/ldr_link_marker.sby reach
	$(SBY) -f -d $(FRAME_DIR)/link_marker_delay dv/link/formal/ldr_link_marker.sby delay

$(FRAME_DIR)/f512/Vldr_frame_tb $(FRAME_DIR)/f4096/Vldr_frame_tb: \
    $(FRAME_DIR)/f%/Vldr_frame_tb: rtl/ldr_frame.f $(wildcard rtl/ldr_frame*.sv) \
    rtl/chk/ldr_frame_chk.sv dv/frame/ldr_frame_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(FRAME_TBFLAGS) --top-module ldr_frame_tb -GFrameCycles=$* -Mdir $(@D) \
	    $(FRAME_RTL) dv/frame/ldr_frame_tb.sv > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(FRAME_DIR)/rec512/Vldr_frame_rec_tb $(FRAME_DIR)/rec4096/Vldr_frame_rec_tb: \
    $(FRAME_DIR)/rec%/Vldr_frame_rec_tb: rtl/ldr_frame.f $(wildcard rtl/ldr_frame*.sv) \
    rtl/chk/ldr_frame_chk.sv dv/frame/ldr_frame_rec_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(FRAME_TBFLAGS) --top-module ldr_frame_rec_tb -GFrameCycles=$* -Mdir $(@D) \
	    $(FRAME_RTL) dv/frame/ldr_frame_rec_tb.sv > $(@D)/build.log 2>&1 \
	    || (cat $(@D)/build.log; exit 1)

$(FRAME_DIR)/skew/Vldr_frame_skew_tb: rtl/ldr_frame_pkg.sv rtl/ldr_frame_slack.sv \
    dv/frame/ldr_frame_skew_fv.sv dv/frame/ldr_frame_skew_sym_fv.sv dv/frame/ldr_frame_skew_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-DECLFILENAME -O2 -j $(VJOBS) $(VCOV) \
	    --top-module ldr_frame_skew_tb -Mdir $(@D) rtl/ldr_pkg.sv rtl/ldr_frame_pkg.sv \
	    rtl/ldr_frame_slack.sv dv/frame/ldr_frame_skew_fv.sv dv/frame/ldr_frame_skew_sym_fv.sv \
	    dv/frame/ldr_frame_skew_tb.sv \
	    > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(FRAME_DIR)/locked/Vldr_frame_rtl_fv_tb: rtl/ldr_frame.f $(wildcard rtl/ldr_frame*.sv) \
    dv/frame/ldr_frame_rtl_fv.sv dv/frame/ldr_frame_rtl_fv_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(FRAME_TBFLAGS) --top-module ldr_frame_rtl_fv_tb -Mdir $(@D) $(FRAME_RTL) \
	    dv/frame/ldr_frame_rtl_fv.sv dv/frame/ldr_frame_rtl_fv_tb.sv > $(@D)/build.log 2>&1 \
	    || (cat $(@D)/build.log; exit 1)

test-frame: $(FRAME_DIR)/f512/Vldr_frame_tb $(FRAME_DIR)/f4096/Vldr_frame_tb \
    $(FRAME_DIR)/rec512/Vldr_frame_rec_tb $(FRAME_DIR)/rec4096/Vldr_frame_rec_tb \
    $(FRAME_DIR)/skew/Vldr_frame_skew_tb $(FRAME_DIR)/locked/Vldr_frame_rtl_fv_tb
	@set -eo pipefail; $(FRAME_DIR)/skew/Vldr_frame_skew_tb $(call COV_FILE,$(FRAME_DIR)/skew/run.dat) | grep -v '^- '
	@set -eo pipefail; for s in 1 2 3; do \
	  $(FRAME_DIR)/locked/Vldr_frame_rtl_fv_tb $(FRAME_RUN) +seed=$$s \
	    $(call COV_FILE,$(FRAME_DIR)/locked/seed_$$s.dat) | grep -v '^- '; done
	@set -eo pipefail; for f in 512 4096; do for c in $(FRAME_REC_CASES); do \
	  $(FRAME_DIR)/rec$$f/Vldr_frame_rec_tb $(FRAME_RUN) +scenario=$$c \
	    $(call COV_FILE,$(FRAME_DIR)/rec$$f/$$c.dat) | grep -v '^- '; \
	done; done
	@set -eo pipefail; $(FRAME_SH_BANDS) for b in narrow wide; do band=band_$$b; for c in $(FRAME_CASES_512); do \
	  $(FRAME_DIR)/f512/Vldr_frame_tb $(FRAME_RUN) +verilator+seed+$${c#*:} $${!band} \
	    +scenario=$${c%:*} +name=$${c%:*}:$$b +seed=$${c#*:} \
	    $(call COV_FILE,$(FRAME_DIR)/f512/$${c%:*}_$${c#*:}_$$b.dat) | grep -v '^- '; done; done
	@set -eo pipefail; $(FRAME_SH_BANDS) for c in $(FRAME_START_CASES); do \
	  IFS=: read scen b s edges <<< "$$c"; band=band_$$b; exact=; \
	  if [ $$edges = exact ]; then exact=+exact; fi; \
	  $(FRAME_DIR)/f512/Vldr_frame_tb $(FRAME_RUN) +verilator+seed+$$s $${!band} $$exact \
	    +scenario=$$scen +name=$$scen:$$b:$$s:$$edges +seed=$$s \
	    $(call COV_FILE,$(FRAME_DIR)/f512/$${scen}_$${s}_$${b}_$$edges.dat) | grep -v '^- '; done
	@set -o pipefail; $(FRAME_SH_BANDS) bad=0; for c in $(FRAME_START_KNOWN); do \
	  IFS=: read scen b s <<< "$$c"; band=band_$$b; signs=; \
	  if [ $$((s % 2)) = 0 ]; then signs=+signs=$$(((s / 2) % 16)); fi; \
	  out=$$($(FRAME_DIR)/f512/Vldr_frame_tb $(FRAME_RUN) +verilator+seed+$$s $${!band} +exact $$signs \
	    +scenario=$$scen +name=$$scen:$$b:$$s:exact +seed=$$s \
	    $(call COV_FILE,$(FRAME_DIR)/f512/$${scen}_$${s}_$${b}_exact.dat) 2>&1 | grep -v '^- '); \
	  if [ $$? = 0 ]; then echo "$$out"; echo "UNEXPECTED PASS $$c: listed in FRAME_START_KNOWN"; bad=1; \
	  elif grep -q '^FAIL .*: synchronization took' <<< "$$out"; then \
	    grep -v '^%\|^\[\|^Aborting' <<< "$$out" | sed 's/^FAIL /KNOWN FAIL /'; \
	  else echo "$$out"; bad=1; fi; \
	done; [ $$bad = 0 ]
	@set -eo pipefail; $(FRAME_SH_BANDS) for b in narrow wide; do band=band_$$b; for c in $(FRAME_CASES_4096); do \
	  $(FRAME_DIR)/f4096/Vldr_frame_tb $(FRAME_RUN) +verilator+seed+$${c#*:} $${!band} \
	    +scenario=$${c%:*} +name=$${c%:*}:$$b +seed=$${c#*:} \
	    $(call COV_FILE,$(FRAME_DIR)/f4096/$${c%:*}_$${c#*:}_$$b.dat) | grep -v '^- '; done; done
	@set -eo pipefail; $(FRAME_SH_BANDS) for b in narrow wide; do band=band_$$b; for s in 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15; do \
	  for c in sweep sweep_twofaced; do \
	    $(FRAME_DIR)/f4096/Vldr_frame_tb $(FRAME_RUN) +scenario=$$c +name=$$c:$$b:$$s +signs=$$s \
	      +seed=$$((30 + s)) +frames=12 $${!band} \
	      $(call COV_FILE,$(FRAME_DIR)/f4096/$${c}_$${s}_$$b.dat) | grep -v '^- '; done; done; done
	@set -eo pipefail; $(FRAME_SH_BANDS) for s in 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15; do \
	  for c in $(FRAME_PHASE_CASES); do \
	    IFS=: read scen b low high <<< "$$c"; band=band_$$b; comp=; \
	    if [ $$scen = sweep_silent ] && [ $$b = narrow ]; then comp=+compreset; fi; \
	    $(FRAME_DIR)/f4096/Vldr_frame_tb $(FRAME_RUN) +scenario=$$scen +name=phase:$$c:$$s \
	      +signs=$$s +seed=$$((50 + s)) +frames=12 +phaselow=$$low +phasehigh=$$high $$comp \
	      $${!band} \
	      $(call COV_FILE,$(FRAME_DIR)/f4096/phase_$${scen}_$${b}_$${low}_$${high}_$$s.dat) \
	      | grep -v '^- '; \
	done; done
	@set -o pipefail; $(FRAME_SH_BANDS) bad=0; for c in $(FRAME_OVERTAKE_CASES); do \
	  IFS=: read f kind band low high <<< "$$c"; lost=lost_$$band; flags=band_$$band; \
	  known=0; case " $(FRAME_OVERTAKE_KNOWN) " in *" $$c "*) known=1;; esac; \
	  case $$kind in \
	    fixed) runs="0 1 2 3 4 5 6 7"; extra="+frames=48";; \
	    drop) runs="0 1 2 3 4 5 6 7"; extra="";; \
	    steer) runs="1 2"; extra="+frames=64 +steer";; \
	  esac; \
	  if [ $$kind = drop ]; then extra="$$extra $${!lost}"; \
	  else extra="$$extra $${!flags}"; fi; \
	  over=0; for s in $$runs; do \
	    out=$$($(FRAME_DIR)/f$$f/Vldr_frame_tb $(FRAME_RUN) +verilator+seed+$$((70 + s)) \
	      +scenario=overtake +name=overtake:$$c:$$s +signs=$$s +seed=$$((70 + s)) \
	      +phaselow=$$low +phasehigh=$$high \
	      $$extra $(call COV_FILE,$(FRAME_DIR)/f$$f/overtake_$${kind}_$${band}_$${low}_$${high}_$$s.dat) \
	      2>&1 | grep -v '^- '); status=$$?; \
	    if [ $$status = 0 ]; then echo "$$out"; \
	    elif [ $$known = 1 ] && grep -q '^FAIL .*above the limit' <<< "$$out"; then \
	      over=$$((over + 1)); sed 's/^FAIL /KNOWN FAIL /' <<< "$$out"; \
	    else echo "$$out"; bad=1; fi; \
	  done; \
	  if [ $$known = 1 ] && [ $$over = 0 ]; then \
	    echo "UNEXPECTED PASS overtake $$c: listed in FRAME_OVERTAKE_KNOWN"; bad=1; fi; \
	done; [ $$bad = 0 ]

# The steered overtaking run at link phase 0.49 must part the edges by more than 4 cycles on the
# locked rule that ignores narrow_band, which shows that the attack finds its fault. A rule that
# holds the bound fails this target, so it is kept out of CI.
# Start time over 2,000 seeds for each band, scenario and kind of link model edge, at 512 cycles
# a frame, where a coarse round is half a frame. Odd seeds draw the rates from ±100 ppm and even
# seeds take the 16 sign combinations in turn. Any run that fails or starts later than 8 frames
# after the last reset release fails the target. A run takes about 0.18 s of CPU, so the target
# needs some 36 minutes on 2 free cores, and it is kept out of CI.
FRAME_START_SEEDS := 2000
FRAME_START_SCENARIOS := twofaced,silent,latejoin_twofaced

.PHONY: frame-start-sweep
frame-start-sweep: $(FRAME_DIR)/f512/Vldr_frame_tb
	python3 dv/frame/ldr_frame_start_sweep.py $< --seeds $(FRAME_START_SEEDS) --jobs $(NPROC) \
	    --scenarios $(FRAME_START_SCENARIOS)

.PHONY: frame-overtake-old
frame-overtake-old: $(FRAME_DIR)/f4096/Vldr_frame_tb
	@set -eo pipefail; $(FRAME_DIR)/f4096/Vldr_frame_tb $(FRAME_RUN) +verilator+seed+71 \
	  +scenario=overtake +name=overtake-old +signs=1 +steer +seed=71 +frames=64 +phaselow=0.49 \
	  +phasehigh=0.49 +narrow=0 +stretch=3 +shrink=-2 +bound=4 +exceed | grep -v '^- '
