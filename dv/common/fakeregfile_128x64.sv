`timescale 1ns / 1fs
// Simulation model of the ASAP7 platform's fakeregfile_128x64 macro
`include "elt_fakeregfile.svh"

`ELT_FAKEREGFILE(fakeregfile_128x64, 128, 64)
