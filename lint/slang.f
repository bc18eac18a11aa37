// Waivers for slang, one a line, each with its reason
