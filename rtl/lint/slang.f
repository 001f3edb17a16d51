// Casts to a parameter-dependent width are kept even where one build makes
// them a no-op, so every build reads the same.
-Wno-useless-cast
