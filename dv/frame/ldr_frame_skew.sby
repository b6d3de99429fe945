[tasks]
prove
phase4096
phase512
phase_limit
slack_symmetry

[options]
~phase_limit: mode prove
phase_limit: mode bmc
phase_limit: depth 12
phase_limit: expect fail

[engines]
~phase_limit: abc pdr
phase_limit: smtbmc yices

[script]
prove: read_slang --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
phase4096: read_slang -G Unit=64 -G DriftMax=27 -G LateWindow=8 -G LinkPhase=2 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
phase512: read_slang -G DriftMax=1 -G LinkPhase=12 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
phase_limit: read_slang -G Unit=64 -G DriftMax=27 -G LateWindow=8 -G LinkPhase=4 --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
slack_symmetry: read_slang --top ldr_frame_skew_sym_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_sym_fv.sv
~slack_symmetry: prep -top ldr_frame_skew_fv
slack_symmetry: prep -top ldr_frame_skew_sym_fv

[files]
rtl/ldr_pkg.sv
rtl/ldr_frame_pkg.sv
rtl/ldr_frame_slack.sv
dv/frame/ldr_frame_skew_fv.sv
dv/frame/ldr_frame_skew_sym_fv.sv
