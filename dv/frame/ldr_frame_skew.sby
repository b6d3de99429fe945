[tasks]
wide_silent
wide_twofaced
narrow_silent
narrow_twofaced
narrow_twofaced_limit
wide_silent512
wide_twofaced512
narrow_silent512
narrow_twofaced512
slack_symmetry

[options]
~narrow_twofaced_limit: mode prove
narrow_twofaced_limit: mode bmc
narrow_twofaced_limit: depth 8
narrow_twofaced_limit: expect fail

[engines]
~narrow_twofaced_limit: abc pdr
narrow_twofaced_limit: smtbmc yices

[script]
wide_silent: read_slang -G Silent=1 -G LinkPhase=31 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
wide_twofaced: read_slang -G LinkPhase=31 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
narrow_silent: read_slang -G Narrow=1 -G SpreadMax=3 -G Silent=1 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
narrow_twofaced: read_slang -G Narrow=1 -G SpreadMax=3 -G LinkPhase=6 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
narrow_twofaced_limit: read_slang -G Narrow=1 -G StartSteps=0 -G LinkPhase=31 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
wide_silent512: read_slang -G DriftMax=4 -G Silent=1 -G LinkPhase=31 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
wide_twofaced512: read_slang -G DriftMax=4 -G LinkPhase=31 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
narrow_silent512: read_slang -G DriftMax=4 -G Narrow=1 -G SpreadMax=3 -G Silent=1 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
narrow_twofaced512: read_slang -G DriftMax=4 -G Narrow=1 -G SpreadMax=3 -G LinkPhase=47 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
slack_symmetry: read_slang --top ldr_frame_skew_sym_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_sym_fv.sv
~slack_symmetry: prep -top ldr_frame_skew_fv
slack_symmetry: prep -top ldr_frame_skew_sym_fv

[files]
rtl/ldr_pkg.sv
rtl/ldr_frame_pkg.sv
rtl/ldr_frame_slack.sv
dv/frame/ldr_frame_skew_fv.sv
dv/frame/ldr_frame_skew_sym_fv.sv
