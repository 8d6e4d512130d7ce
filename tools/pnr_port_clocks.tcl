# virtual port clocks take the arrival of the clock at the registers, at every later step
align_virtual_clocks -follow
