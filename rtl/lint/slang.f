// Waivers of the slang lint, one warning option a line with its reason above it
-Werror
