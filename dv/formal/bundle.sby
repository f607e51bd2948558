# Bundle crossing in three parts. The launch alone shows the spacing, toggle
# and bundle behaviour that the other two take as their receive side. The
# settled task runs both clocks and both resets free and checks what the
# capture samples. The order and delivery tasks run the transmit side on its
# own clock, with launches arriving at any transmit edge under that spacing.
[tasks]
launch
settled
order transmit
delivery transmit

[options]
mode prove
settled: multiclock on

[engines]
abc pdr

[script]
launch: read_slang -I include blt_reset_sync.v blt_sync_bit.v blt_bundle_launch.v blt_bundle_capture.v blt_bundle_formal.sv --top blt_bundle_launch_formal
settled: read_slang -I include blt_reset_sync.v blt_sync_bit.v blt_bundle_launch.v blt_bundle_capture.v blt_bundle_formal.sv --top blt_bundle_formal
order: read_slang -I include blt_reset_sync.v blt_sync_bit.v blt_bundle_launch.v blt_bundle_capture.v blt_bundle_formal.sv --top blt_bundle_capture_formal -G CHECK=1
delivery: read_slang -I include blt_reset_sync.v blt_sync_bit.v blt_bundle_launch.v blt_bundle_capture.v blt_bundle_formal.sv --top blt_bundle_capture_formal -G CHECK=2
prep
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
rtl/blt_reset_sync.v
rtl/blt_sync_bit.v
rtl/blt_bundle_launch.v
rtl/blt_bundle_capture.v
include rtl/include
dv/formal/blt_bundle_formal.sv
