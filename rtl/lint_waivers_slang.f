// slang lint waivers, one option a line, each with its reason above it

// Width casts in parameterized code match the source width in some builds and not in others,
// so a cast that is useless in one build is needed in another.
-Wno-useless-cast
