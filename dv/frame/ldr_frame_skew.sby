[tasks]
silent
twofaced
twofaced_limit
silent512
twofaced512
slack_symmetry

[options]
~twofaced_limit: mode prove
twofaced_limit: mode bmc
twofaced_limit: depth 16
twofaced_limit: expect fail

[engines]
~twofaced_limit: abc pdr
twofaced_limit: smtbmc yices

[script]
silent: read_slang -G Silent=1 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
twofaced: read_slang -G LinkPhase=6 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
twofaced_limit: read_slang -G LinkPhase=7 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
silent512: read_slang -G DriftMax=4 -G Silent=1 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
twofaced512: read_slang -G DriftMax=4 -G LinkPhase=47 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
slack_symmetry: read_slang --top ldr_frame_skew_sym_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_sym_fv.sv
~slack_symmetry: prep -top ldr_frame_skew_fv
slack_symmetry: prep -top ldr_frame_skew_sym_fv

[files]
rtl/ldr_pkg.sv
rtl/ldr_frame_pkg.sv
rtl/ldr_frame_slack.sv
dv/frame/ldr_frame_skew_fv.sv
dv/frame/ldr_frame_skew_sym_fv.sv
