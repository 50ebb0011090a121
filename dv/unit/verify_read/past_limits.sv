// Build for images past the ruleset limits

`define PPK_OUT_OF_LIMIT_IMAGES
