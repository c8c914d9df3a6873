// Strictness of the slang pass
-Wextra
-Wpedantic
-Wconversion
-Wunused
-Werror
--error-limit 0

// Waivers
// $clog2 returns a signed integer, and widths are declared int unsigned.
-Wno-sign-conversion
// The primitive list holds every primitive and macro model, and one build uses only some of them.
-Wno-unused-def
// The shared package also serves the testbenches and checkers, which use names that the RTL does not.
-Wno-unused-package-parameter
-Wno-unused-package-typedef
-Wno-unused-package-subroutine
// Inputs that a build leaves unused are gathered into signals named unused_*, which Verilator's lint recognizes.
-Wno-unused-but-set-variable
// A packed array and a vector of the same width hold the same bits; register fields are written as vectors.
-Wno-packed-array-conv
// A cast that sizes a value inside a generate loop is needed in some iterations and the same type in others.
-Wno-useless-cast
