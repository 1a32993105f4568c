// Width casts are written against named widths that differ between variants
// and instances (rule_index is 15 bits in V4 and 14 in V6, RAM data is padded
// to whole macros only in some instances). Such a cast is the identity in one
// build and needed in the other.
-Wno-useless-cast
