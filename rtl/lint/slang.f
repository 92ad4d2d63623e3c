-Wextra
-Wunused
-Werror
--error-limit=0

// Shared packages hold constants for every unit, the testbenches and the
// register header, so a build that leaves some of them unread is expected.
-Wno-unused-package-parameter

// Every unique case carries a default arm so that synthesis has a value for
// codes outside the list. The simulator still reports overlaps and misses.
-Wno-case-redundant-default

// Width casts in parameterized code keep every width explicit. At some
// parameter values such a cast is the identity, which is not a fault.
-Wno-useless-cast
