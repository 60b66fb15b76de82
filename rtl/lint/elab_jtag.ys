# Structural elaboration check of the JTAG front end alone: no latch, no
# combinational loop, no undriven or multiply driven net, no asynchronous
# reset flop (the same checks as the sequencer's elaboration check).
read_slang -f rtl/jtag/jtag.f --top elver_jtag_top
hierarchy -check -top elver_jtag_top
# read_slang drives a variable that is never assigned, wholly or in part,
# from a buffer of x rather than leaving it undriven, which check cannot see:
# turn those x inputs into $anyseq cells and name the wires they reach.
setundef -anyseq t:$buf
select -assert-none t:$anyseq %co3 w:* %i
proc
check -assert
flatten
check -assert
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
# The house style resets synchronously; proc makes these from async resets.
select -assert-none t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre
