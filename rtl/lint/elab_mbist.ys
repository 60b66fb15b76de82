# Structural elaboration check of the March memory BIST: no latch, no
# combinational loop, no undriven or multiply driven net, no asynchronous reset.
read_slang -f rtl/mbist/mbist.f --top elver_mbist_top
hierarchy -check -top elver_mbist_top
# read_slang drives a never-assigned variable from a buffer of x; make those
# $anyseq cells and fail on any wire they reach (see elab.ys).
setundef -anyseq t:$buf
select -assert-none t:$anyseq %co3 w:* %i
proc
check -assert
flatten
check -assert
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
select -assert-none t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre
