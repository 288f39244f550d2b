# Sphinx settings for the Billow-CI documents

project = "Billow-CI"
master_doc = "index"
exclude_patterns = ["_build"]
html_theme = "alabaster"
