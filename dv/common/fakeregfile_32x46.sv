`timescale 1ns / 1fs
// Simulation model of the ASAP7 platform's fakeregfile_32x46 macro
`include "elt_fakeregfile.svh"

`ELT_FAKEREGFILE(fakeregfile_32x46, 32, 46)
