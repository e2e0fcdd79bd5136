// Lint waivers, one reason each

// Width casts in parameterized code are needed at some sizes and redundant at others.
-Wno-useless-cast
