`timescale 1ns / 1fs
// Simulation model of the ASAP7 platform's fakeregfile_64x64 macro
`include "elt_fakeregfile.svh"

`ELT_FAKEREGFILE(fakeregfile_64x64, 64, 64)
