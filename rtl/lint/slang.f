// The file lists carry the whole wrapper library, and a build uses only part of it.
-Wno-unused-def

// Packages hold the constants of every unit and both builds, so a build need not use each one.
-Wno-unused-package-parameter

// A comparison or sum of a vector with a sized cast of an integer parameter is evaluated
// unsigned, which is what the design means. Verilator's WIDTH check still covers the widths.
-Wno-sign-compare
-Wno-sign-conversion
-Wno-arith-op-mismatch

// State machines cover the remaining states with a default item.
-Wno-case-enum-explicit

// A unique case keeps its default so that synthesis and simulation agree on illegal values.
-Wno-case-redundant-default

// Width casts in parameterized code are identities for some parameter values.
-Wno-useless-cast

// Signals named unused_* collect the bits that a build leaves unread, as Verilator expects.
// Verilator's UNUSEDSIGNAL still reports every other signal that is set and never read.
-Wno-unused-but-set-variable

// A packed array and a vector of the same width are assigned to each other on purpose, such as
// the streams of a sample word. Verilator's WIDTH check covers a difference in width.
-Wno-packed-array-conv
