// slang options for make lint: the extra, conversion, unused and pedantic
// groups on top of the defaults, every warning an error
--timescale 1ns/1ps
--error-limit 0
-Wextra
-Wconversion
-Wunused
-Wpedantic
-Werror

// Waivers, each with its reason

// The package holds the constants, types and functions of every unit, and a
// build or a unit top leaves some of them unused.
-Wno-unused-package-parameter
-Wno-unused-package-typedef
-Wno-unused-package-subroutine

// Verilator's WIDTH rules ask for width casts that slang finds redundant, and
// a cast in parameterized code can matter only at other parameter values.
-Wno-useless-cast

// Loop indices and genvars are signed ints, so every width cast of one is
// reported as a sign change. Signed datapaths are checked against the
// reference model instead.
-Wno-sign-conversion

// Bits a unit does not need (spare fields, upper bits of a management word,
// dropped product bits) are collected into signals named unused_*, as
// Verilator's UNUSEDSIGNAL rule expects, and never read. Verilator still
// checks every other signal for being set and not used.
-Wno-unused-but-set-variable
