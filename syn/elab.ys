hierarchy -check

# Undriven bits. read_slang ties every undriven variable bit to x through a
# buffer, so those buffers are found by turning x into $anyseq cells.
design -save elab_read
setundef -anyseq
select -set undriven t:$anyseq %x2:+[Y,A] t:$buf %i
select -list @undriven %co:+[Y] w:* %i
select -assert-none @undriven
design -load elab_read

# Latches
proc
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Combinational loops (a latch in always_comb shows up here) and multiple drivers
flatten
check -assert
