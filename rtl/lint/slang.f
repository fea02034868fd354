# slang options, one a line, each below the reason for it
