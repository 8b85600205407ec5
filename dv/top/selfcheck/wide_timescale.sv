// The wide periods are whole femtoseconds only. The file is listed first, so that every file of
// the bench takes this unit and none is left on a default of its own.
`timescale 1ns / 1fs
