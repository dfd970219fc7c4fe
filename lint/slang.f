// Waivers for slang

-Wno-useless-cast  // A width cast written for one build size is a no-op at another, and Verilator needs it there.
-Wno-case-redundant-default  // Every case keeps a default arm, so an unknown selector can never infer a latch.
