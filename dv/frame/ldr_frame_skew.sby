[tasks]
wide_silent prove
wide_twofaced prove
wide_lost prove
wide_lost_step step
narrow_silent prove
narrow_twofaced prove
narrow_lost prove
narrow_lost_step step
narrow_twofaced_limit
wide_silent512 prove
wide_twofaced512 prove
narrow_silent512 prove
narrow_twofaced512 prove
slack_symmetry prove

[options]
prove: mode prove
step: mode bmc
step: depth 4
narrow_twofaced_limit: mode bmc
narrow_twofaced_limit: depth 8
narrow_twofaced_limit: expect fail

[engines]
prove: abc pdr
step: smtbmc yices
narrow_twofaced_limit: smtbmc yices

[script]
wide_silent: read_slang -G Silent=1 -G LinkPhase=31 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
wide_twofaced: read_slang -G LinkPhase=31 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
wide_lost: read_slang -G SpreadMax=5 -G StartSteps=255 -G LostOnce=1 -G LinkPhase=31 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
wide_lost_step: read_slang -G StartSteps=319 -G StepDown=8 -G StepDownAbove=255 -G LinkPhase=31 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
narrow_lost: read_slang -G Narrow=1 -G SpreadMax=4 -G StartSteps=191 -G LostOnce=1 -G LinkPhase=6 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
narrow_lost_step: read_slang -G Narrow=1 -G SpreadMax=4 -G StartSteps=255 -G StepDown=1 -G StepDownAbove=191 -G LinkPhase=6 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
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
