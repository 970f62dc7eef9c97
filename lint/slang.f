// Warnings are errors, with the extra checks on (width truncation and expansion among them).
-Werror
-Wextra
// A cast to a width or type taken from a parameter is needed for some values of the parameter
// and useless for others, so it is kept and not reported.
-Wno-useless-cast
// Every case keeps a default arm, also where the items name every value, so that a value with
// unknown bits reaches a known branch in simulation as it does in synthesis.
-Wno-case-redundant-default
