// A width cast in a parameterized module is a no-op for some parameter
// values (gz_rf_1r1w with a width of whole macros) and needed for others.
-Wno-useless-cast
