// Build for images past the ruleset limits

`define PPK_IMAGE_OUTSIDE_LIMITS
